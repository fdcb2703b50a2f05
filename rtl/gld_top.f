// Shared package
rtl/gld_pkg.sv
// Common cells
-f rtl/common/common.f
// RAM wrappers
-f rtl/mem/mem.f
// Link front end and fragment parser
-f rtl/rx/rx.f
// Hit filter
-f rtl/filter/filter.f
// Event table and matcher
-f rtl/event/event.f
// Fragment buffer
-f rtl/buffer/buffer.f
// Uplink scheduler and formatter
-f rtl/uplink/uplink.f
// Registers and counters
-f rtl/regs/regs.f
// Trigger throttle
rtl/gld_trigger_throttle.sv
// Reset synchronizer and trigger input register
rtl/gld_glue.sv
// Top level
rtl/gld_top.sv
