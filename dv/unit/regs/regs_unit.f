// Registers, counters and trigger throttle with their unit tests
rtl/gld_pkg.sv
rtl/common/gld_tmr_reg.sv
-f rtl/regs/regs.f
rtl/gld_trigger_throttle.sv
dv/unit/regs/tb_gld_regs.sv
dv/unit/regs/tb_gld_trigger_throttle.sv
