[options]
mode bmc
# The model holds no state, so one bounded step covers every input and is a full proof. The
# same check as an induction took 1041 s here, the bounded step 225 s.
depth 1

[engines]
# Yices had not finished after 900 s here
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL --top secded_top -G DataW=132 gld_pkg.sv gld_secded_pkg.sv gld_secded_enc.sv gld_secded_dec.sv gld_secded_props.sv secded_top.sv
prep -top secded_top

[files]
../../rtl/gld_pkg.sv
../../rtl/common/gld_secded_pkg.sv
../../rtl/common/gld_secded_enc.sv
../../rtl/common/gld_secded_dec.sv
gld_secded_props.sv
secded_top.sv
