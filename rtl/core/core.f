rtl/common/srg_pkg.sv
rtl/core/srg_core_pkg.sv
rtl/core/srg_expseq_pkg.sv
rtl/core/srg_ecc_curves_pkg.sv
rtl/core/srg_eccseq_pkg.sv
rtl/common/macros/srg_sram_1p_model.sv
rtl/common/macros/srg_sram_2p_model.sv
rtl/common/macros/RM_IHPSG13_1P_256x32_c2_bm_bist.sv
rtl/common/macros/RM_IHPSG13_1P_512x32_c2_bm_bist.sv
rtl/common/macros/RM_IHPSG13_1P_1024x32_c2_bm_bist.sv
rtl/common/macros/RM_IHPSG13_1P_2048x64_c2_bm_bist.sv
rtl/common/macros/RM_IHPSG13_2P_256x32_c2_bm_bist.sv
rtl/common/macros/RM_IHPSG13_2P_512x32_c2_bm_bist.sv
rtl/common/macros/RM_IHPSG13_2P_1024x32_c2_bm_bist.sv
rtl/common/srg_ram_sp.sv
rtl/common/srg_ram_1r1w.sv
rtl/core/srg_mult32_pipe.sv
rtl/core/srg_mmul_pe.sv
rtl/core/srg_mmul_quotient.sv
rtl/core/srg_mmul.sv
rtl/core/srg_bnalu.sv
rtl/core/srg_seq_issue.sv
rtl/core/srg_expseq_rom.sv
rtl/core/srg_expseq_window.sv
rtl/core/srg_expseq_decode.sv
rtl/core/srg_expseq_scan.sv
rtl/core/srg_expseq_sizes.sv
rtl/core/srg_expseq.sv
rtl/core/srg_eccseq_rom.sv
rtl/core/srg_eccseq.sv
rtl/core/srg_core_rams.sv
rtl/core/srg_core_xfer.sv
rtl/core/srg_core.sv
