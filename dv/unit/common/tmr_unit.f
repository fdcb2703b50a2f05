// TMR register and its unit test
rtl/common/gld_tmr_reg.sv
dv/unit/common/tb_gld_tmr_reg.sv
