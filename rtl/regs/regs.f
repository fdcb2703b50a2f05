rtl/regs/gld_regs_counters.sv
rtl/regs/gld_regs.sv
