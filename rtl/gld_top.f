rtl/gld_pkg.sv
-f rtl/common/common.f
-f rtl/mem/mem.f
-f rtl/rx/rx.f
-f rtl/filter/filter.f
-f rtl/event/event.f
-f rtl/buffer/buffer.f
-f rtl/uplink/uplink.f
-f rtl/regs/regs.f
rtl/gld_trigger_throttle.sv
rtl/gld_top.sv
