// Top level with the upset access modules bound in
-f dv/gld_top_sim.f
dv/tb/gld_upset_pkg.sv
dv/tb/gld_upset_bind.sv
dv/tb/gld_upset_sync_bind.sv
dv/unit/top/tb_gld_top_upset.sv
