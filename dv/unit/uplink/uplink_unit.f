// Uplink scheduler and its unit test
rtl/gld_pkg.sv
-f rtl/common/common.f
-f rtl/uplink/uplink.f
dv/unit/uplink/tb_gld_uplink_sched.sv
