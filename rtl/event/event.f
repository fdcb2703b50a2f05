rtl/event/gld_event_pkg.sv
rtl/event/gld_event_ring.sv
rtl/event/gld_event_release.sv
rtl/event/gld_event_merge.sv
rtl/event/gld_event_table.sv
rtl/event/gld_event_matcher.sv
rtl/event/gld_chip_health.sv
rtl/event/gld_event_core.sv
