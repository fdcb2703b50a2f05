[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D FORMAL --top skid_top gld_tmr_reg.sv gld_skid.sv gld_fifo_props.sv skid_top.sv
prep -top skid_top

[files]
../../rtl/common/gld_tmr_reg.sv
../../rtl/common/gld_skid.sv
gld_fifo_props.sv
skid_top.sv
