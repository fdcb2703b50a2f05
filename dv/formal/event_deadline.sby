[options]
mode bmc
depth 16

[engines]
abc bmc3

[script]
read_slang -D FORMAL -D EVENT_DEADLINE -D EVENT_SHORT_TIMEOUT --top event_table_top gld_pkg.sv gld_event_pkg.sv gld_tmr_reg.sv gld_event_ring.sv gld_event_release.sv gld_event_merge.sv gld_event_table.sv gld_event_table_props.sv gld_event_table_bind.sv event_table_top.sv
prep -top event_table_top

[files]
../../rtl/gld_pkg.sv
../../rtl/event/gld_event_pkg.sv
../../rtl/common/gld_tmr_reg.sv
../../rtl/event/gld_event_ring.sv
../../rtl/event/gld_event_release.sv
../../rtl/event/gld_event_merge.sv
../../rtl/event/gld_event_table.sv
gld_event_table_props.sv
gld_event_table_bind.sv
event_table_top.sv
