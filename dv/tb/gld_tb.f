// The top still has one uplink; this define goes once it has two
+define+GLD_TB_ONE_UPLINK
-f dv/gld_top_sim.f
+incdir+dv/tb
dv/tb/gld_tb_if.sv
dv/tb/gld_tb_cover.sv
dv/tb/gld_tb_pkg.sv
dv/tb/gld_upset_pkg.sv
dv/tb/tb.sv
