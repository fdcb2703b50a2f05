// Reset synchronizer and its unit test
rtl/common/gld_reset_sync.sv
dv/unit/common/tb_gld_reset_sync.sv
