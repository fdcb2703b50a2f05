# As buf_arbiter_truncate_writer0.sby, for writer 2
[options]
mode prove
depth 40

[engines]
abc scorr; pdr
smtbmc --basecase yices

[script]
# SYNTHESIS leaves out the RTL's own assertions, which the frontend does not read
read_slang -D SYNTHESIS -D FORMAL --top buf_arbiter_truncate_top -G Chip=2 gld_pkg.sv gld_buf_pkg.sv gld_tmr_reg.sv gld_rr_arb.sv gld_fifo.sv gld_skid.sv gld_record_packer.sv gld_page_chain.sv gld_share_credit.sv gld_frag_writer.sv gld_buf_arbiter.sv buf_arbiter_truncate_top.sv
prep -top buf_arbiter_truncate_top

[files]
../../rtl/gld_pkg.sv
../../rtl/buffer/gld_buf_pkg.sv
../../rtl/common/gld_tmr_reg.sv
../../rtl/common/gld_rr_arb.sv
../../rtl/common/gld_fifo.sv
../../rtl/common/gld_skid.sv
../../rtl/buffer/gld_record_packer.sv
../../rtl/buffer/gld_page_chain.sv
../../rtl/buffer/gld_share_credit.sv
../../rtl/buffer/gld_frag_writer.sv
../../rtl/buffer/gld_buf_arbiter.sv
buf_arbiter_truncate_top.sv
