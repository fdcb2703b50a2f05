// Top-level testbench with the error correction tests, which reach the SRAM macro models by name
+define+GLD_TB_ECC
-f dv/tb/gld_tb.f
