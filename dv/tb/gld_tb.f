-f dv/gld_top_sim.f
+incdir+dv/tb
dv/tb/gld_tb_if.sv
dv/tb/gld_tb_cover.sv
dv/tb/gld_tb_pkg.sv
dv/tb/gld_upset_pkg.sv
dv/tb/tb.sv
