macros/RM_IHPSG13_1P_1024x64_c2_bm_bist.sv
macros/RM_IHPSG13_1P_256x64_c2_bm_bist.sv
macros/RM_IHPSG13_1P_512x64_c2_bm_bist.sv
macros/RM_IHPSG13_1P_64x64_c2_bm_bist.sv
macros/RM_IHPSG13_2P_256x32_c2_bm_bist.sv
macros/RM_IHPSG13_2P_512x32_c2_bm_bist.sv
macros/RM_IHPSG13_2P_64x32_c2.sv
macros/sbk_macro_1p_model.sv
macros/sbk_macro_2p_model.sv
