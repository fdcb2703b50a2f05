[options]
mode prove
# The model holds no state, so induction over one step is a full proof
depth 1

[engines]
# Yices had finished neither step after 900 s here, and Bitwuzla finished both in 1041 s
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
