rtl/uplink/gld_uplink_pkg.sv
rtl/uplink/gld_monitor_queue.sv
rtl/uplink/gld_uplink_formatter.sv
rtl/uplink/gld_uplink_sched.sv
