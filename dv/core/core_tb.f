-f rtl/core/core.f
dv/core/tb_srg_core.sv
