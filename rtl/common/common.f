rtl/common/gld_tmr_reg.sv
rtl/common/gld_reset_sync.sv
rtl/common/gld_fifo.sv
rtl/common/gld_skid.sv
rtl/common/gld_rr_arb.sv
rtl/common/gld_crc32.sv
rtl/common/gld_secded_pkg.sv
rtl/common/gld_secded_enc.sv
rtl/common/gld_secded_dec.sv
