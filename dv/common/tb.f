-f rtl/common.f
-f rtl/sram_models.f
dv/common/ram_sp_check.sv
dv/common/ram_1r1w_check.sv
dv/common/tb_common.sv
