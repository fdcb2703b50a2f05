// Receive path units and their testbenches
rtl/gld_pkg.sv
rtl/common/gld_tmr_reg.sv
rtl/common/gld_fifo.sv
rtl/common/gld_crc32.sv
-f rtl/rx/rx.f
dv/unit/rx/gld_rx_tb_pkg.sv
dv/unit/rx/tb_gld_link_frontend.sv
dv/unit/rx/tb_gld_frag_parser.sv
