// Hit filter and its unit test
rtl/gld_pkg.sv
rtl/common/gld_tmr_reg.sv
rtl/common/gld_fifo.sv
-f rtl/filter/filter.f
dv/unit/filter/tb_gld_hit_filter.sv
