rtl/common/srg_pkg.sv
rtl/core/srg_core_pkg.sv
rtl/core/srg_bnalu.sv
dv/bnalu/tb_bnalu.sv
