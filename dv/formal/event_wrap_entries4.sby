# The table takes one trigger a cycle and releases an entry whose chips are all excluded on the
# cycle after its allocation, so the twelfth release of the four-entry ring (every entry used
# three times) can land by step 14, and depth 20 leaves room for a fully bound and done entry
# after two wraps. The cover trace gives the exact steps.
[options]
mode cover
depth 20

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D EVENT_WRAP --top event_table_top -G NumEntries=4 gld_pkg.sv gld_event_pkg.sv gld_tmr_reg.sv gld_event_ring.sv gld_event_release.sv gld_event_merge.sv gld_event_table.sv gld_event_table_props.sv gld_event_table_bind.sv event_table_top.sv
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
