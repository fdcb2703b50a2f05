rtl/regs/gld_regs_pkg.sv
rtl/regs/gld_regs_config.sv
rtl/regs/gld_regs_cam_staging.sv
rtl/regs/gld_regs_control.sv
rtl/regs/gld_regs_counters.sv
rtl/regs/gld_regs_status.sv
rtl/regs/gld_regs.sv
