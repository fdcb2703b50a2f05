// Common unit tests with the FIFO checker bound in
-f dv/unit/common/common_unit.f
dv/formal/gld_fifo_props.sv
dv/formal/gld_fifo_bind.sv
