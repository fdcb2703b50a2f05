# k-induction over 12 steps with every timeout free, so the base case also sees short timeouts
# expire
[options]
mode prove
depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D EVENT_DEADLINE --top event_table_top -G NumEntries=4 gld_pkg.sv gld_event_pkg.sv gld_tmr_reg.sv gld_event_ring.sv gld_event_release.sv gld_event_merge.sv gld_event_table.sv gld_event_table_props.sv gld_event_table_bind.sv event_table_top.sv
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
