[options]
mode cover
depth 12

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL --top release_fifos_top gld_tmr_reg.sv gld_fifo.sv gld_pair_arb.sv gld_release_arb.sv release_fifos_top.sv
prep -top release_fifos_top

[files]
../../rtl/common/gld_tmr_reg.sv
../../rtl/common/gld_fifo.sv
../../rtl/buffer/gld_pair_arb.sv
../../rtl/buffer/gld_release_arb.sv
release_fifos_top.sv
