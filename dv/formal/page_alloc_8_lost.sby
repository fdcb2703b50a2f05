[options]
mode bmc
depth 15

[engines]
smtbmc bitwuzla

[script]
# SYNTHESIS leaves out the RTL's own assertions, which the frontend does not read
read_slang -D SYNTHESIS -D FORMAL -G NumPages=8 -G Losses=1 --top page_alloc_top gld_pkg.sv gld_buf_pkg.sv gld_tmr_reg.sv gld_rr_arb.sv gld_fifo.sv gld_ram_2p.sv gld_sram_model_formal.sv RM_IHPSG13_2P_512x16_c2_bm_bist.sv gld_secded_pkg.sv gld_secded_enc.sv gld_secded_dec.sv gld_page_alloc.sv gld_page_alloc_props.sv page_alloc_top.sv
prep -top page_alloc_top

[files]
../../rtl/common/gld_tmr_reg.sv
../../rtl/gld_pkg.sv
../../rtl/buffer/gld_buf_pkg.sv
../../rtl/common/gld_rr_arb.sv
../../rtl/common/gld_fifo.sv
../../rtl/mem/gld_ram_2p.sv
gld_sram_model_formal.sv
../macros/RM_IHPSG13_2P_512x16_c2_bm_bist.sv
../../rtl/common/gld_secded_pkg.sv
../../rtl/common/gld_secded_enc.sv
../../rtl/common/gld_secded_dec.sv
../../rtl/buffer/gld_page_alloc.sv
gld_page_alloc_props.sv
page_alloc_top.sv
