blw_sram_model.sv
RM_IHPSG13_1P_2048x64_c2_bm_bist.sv
RM_IHPSG13_1P_256x32_c2_bm_bist.sv
RM_IHPSG13_2P_1024x32_c2_bm_bist.sv
