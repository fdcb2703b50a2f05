// Top-level testbench with the upset access modules bound into every protected register
-f dv/tb/gld_tb.f
dv/tb/gld_upset_bind.sv
dv/tb/gld_upset_sync_bind.sv
