rtl/common/srg_pkg.sv
rtl/shared/srg_entropy.sv
dv/keystore/tb_entropy.sv
