srg_pkg.sv
srg_core_pkg.sv
srg_qmgr_pkg.sv
srg_qmgr_zero.sv
qmgr_zero_bound.sv
