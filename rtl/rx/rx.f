rtl/rx/gld_rx_pkg.sv
rtl/rx/gld_gearbox.sv
rtl/rx/gld_block_lock.sv
rtl/rx/gld_descrambler.sv
rtl/rx/gld_link_frontend.sv
rtl/rx/gld_record_unpacker.sv
rtl/rx/gld_frag_parser.sv
