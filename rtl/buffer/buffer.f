rtl/buffer/gld_buf_pkg.sv
rtl/buffer/gld_record_packer.sv
rtl/buffer/gld_page_chain.sv
rtl/buffer/gld_share_credit.sv
rtl/buffer/gld_frag_writer.sv
rtl/buffer/gld_page_alloc.sv
rtl/buffer/gld_pair_arb.sv
rtl/buffer/gld_release_arb.sv
rtl/buffer/gld_buf_arbiter.sv
rtl/buffer/gld_frag_reader.sv
rtl/buffer/gld_desc_store.sv
rtl/buffer/gld_frag_buffer.sv
