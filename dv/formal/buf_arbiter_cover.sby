# Covers on the model of buf_arbiter.sby
[options]
mode cover
depth 20

[engines]
smtbmc yices

[script]
# SYNTHESIS leaves out the RTL's own assertions, which the frontend does not read
read_slang -D SYNTHESIS -D FORMAL --top buf_arbiter_top gld_pkg.sv gld_buf_pkg.sv gld_tmr_reg.sv gld_rr_arb.sv gld_buf_arbiter.sv gld_buf_arbiter_props.sv buf_arbiter_top.sv
prep -top buf_arbiter_top

[files]
../../rtl/gld_pkg.sv
../../rtl/buffer/gld_buf_pkg.sv
../../rtl/common/gld_tmr_reg.sv
../../rtl/common/gld_rr_arb.sv
../../rtl/buffer/gld_buf_arbiter.sv
gld_buf_arbiter_props.sv
buf_arbiter_top.sv
