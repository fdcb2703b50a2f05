// Event core and its unit test
+incdir+dv/unit/event
rtl/gld_pkg.sv
rtl/common/gld_tmr_reg.sv
rtl/common/gld_rr_arb.sv
-f rtl/event/event.f
dv/unit/event/tb_gld_event_core.sv
