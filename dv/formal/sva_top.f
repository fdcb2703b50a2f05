// Top-level testbench with every formal checker bound in
-f dv/tb/gld_tb.f
dv/formal/gld_fifo_props.sv
dv/formal/gld_fifo_bind.sv
dv/formal/gld_event_table_props.sv
dv/formal/gld_event_table_bind.sv
dv/formal/gld_page_alloc_props.sv
dv/formal/gld_page_alloc_bind.sv
dv/formal/gld_buf_arbiter_props.sv
dv/formal/gld_buf_arbiter_bind.sv
