# Depth 10 checks steps 0 to 9 from reset, in which up to 9 entries are allocated. With two
# release pointers depth 11 ran past 10 minutes on a loaded machine.
[options]
mode bmc
depth 10

[engines]
abc bmc3

[script]
read_slang -D FORMAL -D EVENT_ORDER --top event_table_top gld_pkg.sv gld_event_pkg.sv gld_tmr_reg.sv gld_event_ring.sv gld_event_release.sv gld_event_merge.sv gld_event_table.sv gld_event_table_props.sv gld_event_table_bind.sv event_table_top.sv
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
