-f rtl/core/mmul.f
dv/mmul/tb_srg_mmul.sv
