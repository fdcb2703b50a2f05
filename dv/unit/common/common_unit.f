// Common cells and their unit tests
rtl/common/gld_tmr_reg.sv
rtl/common/gld_fifo.sv
rtl/common/gld_rr_arb.sv
dv/unit/common/tb_gld_fifo.sv
dv/unit/common/tb_gld_rr_arb.sv
