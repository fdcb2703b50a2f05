# ABC merges signals that it proves equal (scorr) before PDR. The three copies of every protected
# register agree from the reset on, so PDR then works on one copy of the table state.
[options]
mode prove

[engines]
abc scorr; pdr

[script]
read_slang -D FORMAL -D EVENT_ORDER --top event_table_top -G NumEntries=4 gld_pkg.sv gld_event_pkg.sv gld_tmr_reg.sv gld_event_ring.sv gld_event_release.sv gld_event_merge.sv gld_event_table.sv gld_event_table_props.sv gld_event_table_bind.sv event_table_top.sv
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
