// Top-level testbench with the upset access modules bound into every protected register
// The directed upset test holds channels inside the units by name, which only this build has
+define+GLD_TB_UPSET
-f dv/tb/gld_tb.f
dv/tb/gld_upset_bind.sv
dv/tb/gld_upset_sync_bind.sv
