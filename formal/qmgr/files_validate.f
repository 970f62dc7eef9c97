srg_pkg.sv
srg_core_pkg.sv
srg_qmgr_pkg.sv
srg_qmgr_window.sv
srg_qmgr_cost.sv
srg_qmgr_validate.sv
ram_1r1w_free.sv
qmgr_validate_bound.sv
