rtl/common/srg_pkg.sv
rtl/core/srg_core_pkg.sv
rtl/host/srg_qmgr_pkg.sv
rtl/keygen/srg_keygen_pkg.sv
rtl/common/srg_frame.sv
rtl/keygen/srg_keygen_fetch.sv
dv/keygen/tb_keygen_fetch.sv
