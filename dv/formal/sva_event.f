// Event core unit test with the event table checker bound in
-f dv/unit/event/event_unit.f
dv/formal/gld_event_table_props.sv
dv/formal/gld_event_table_bind.sv
