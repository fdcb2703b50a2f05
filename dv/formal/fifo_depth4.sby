[options]
mode prove

[engines]
abc pdr

[script]
read_slang --ignore-assertions --top fifo_dut -G DEPTH=4 gld_tmr_reg.sv gld_fifo.sv fifo_dut.sv
read_slang -D FORMAL --top fifo_top -G DEPTH=4 gld_fifo_props.sv fifo_top.sv
prep -top fifo_top

[files]
../../rtl/common/gld_tmr_reg.sv
../../rtl/common/gld_fifo.sv
fifo_dut.sv
gld_fifo_props.sv
fifo_top.sv
