-f rtl/gld_top.f
// SRAM macro models
dv/macros/gld_sram_model.sv
dv/macros/RM_IHPSG13_1P_2048x64_c2_bm_bist.sv
dv/macros/RM_IHPSG13_1P_1024x32_c2_bm_bist.sv
dv/macros/RM_IHPSG13_2P_512x16_c2_bm_bist.sv
dv/macros/RM_IHPSG13_2P_256x32_c2_bm_bist.sv
dv/macros/RM_IHPSG13_2P_256x16_c2_bm_bist.sv
