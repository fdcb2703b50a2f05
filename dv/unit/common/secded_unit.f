// SECDED codec and its unit test, with the checker of its proofs
rtl/gld_pkg.sv
rtl/common/gld_secded_pkg.sv
rtl/common/gld_secded_enc.sv
rtl/common/gld_secded_dec.sv
dv/formal/gld_secded_props.sv
dv/unit/common/tb_gld_secded.sv
