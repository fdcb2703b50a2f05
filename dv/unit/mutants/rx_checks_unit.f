// Directed link front end checks written for mutants that the unit tests missed
rtl/gld_pkg.sv
rtl/common/gld_tmr_reg.sv
rtl/common/gld_fifo.sv
rtl/common/gld_crc32.sv
-f rtl/rx/rx.f
dv/unit/rx/gld_rx_tb_pkg.sv
dv/unit/mutants/tb_gld_link_frontend_checks.sv
