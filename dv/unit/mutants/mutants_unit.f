// Directed tests written for mutants that the unit tests missed
rtl/gld_pkg.sv
-f rtl/common/common.f
-f rtl/mem/mem.f
-f rtl/buffer/buffer.f
dv/macros/gld_sram_model.sv
dv/macros/RM_IHPSG13_1P_2048x64_c2_bm_bist.sv
dv/macros/RM_IHPSG13_1P_1024x32_c2_bm_bist.sv
dv/macros/RM_IHPSG13_2P_512x16_c2_bm_bist.sv
dv/macros/RM_IHPSG13_2P_256x32_c2_bm_bist.sv
dv/macros/RM_IHPSG13_2P_256x16_c2_bm_bist.sv
dv/unit/mutants/tb_gld_frag_buffer_checks.sv
