rtl/common/macros/srg_sram_1p_model.sv
rtl/common/macros/srg_sram_2p_model.sv
rtl/common/macros/RM_IHPSG13_1P_256x32_c2_bm_bist.sv
rtl/common/macros/RM_IHPSG13_1P_512x32_c2_bm_bist.sv
rtl/common/macros/RM_IHPSG13_1P_1024x32_c2_bm_bist.sv
rtl/common/macros/RM_IHPSG13_1P_2048x64_c2_bm_bist.sv
rtl/common/macros/RM_IHPSG13_2P_64x32_c2.sv
rtl/common/macros/RM_IHPSG13_2P_256x32_c2_bm_bist.sv
rtl/common/macros/RM_IHPSG13_2P_512x32_c2_bm_bist.sv
rtl/common/macros/RM_IHPSG13_2P_1024x32_c2_bm_bist.sv
