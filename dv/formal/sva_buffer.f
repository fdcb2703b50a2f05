// Fragment buffer unit test with the FIFO, page allocator and port arbiter checkers bound in
-f dv/unit/buffer/buffer_unit.f
dv/formal/gld_fifo_props.sv
dv/formal/gld_fifo_bind.sv
dv/formal/gld_page_alloc_props.sv
dv/formal/gld_page_alloc_bind.sv
dv/formal/gld_buf_arbiter_props.sv
dv/formal/gld_buf_arbiter_bind.sv
