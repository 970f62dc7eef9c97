srg_pkg.sv
srg_core_pkg.sv
srg_qmgr_pkg.sv
srg_qmgr_window.sv
srg_qmgr_fetch.sv
qmgr_fetch_bound.sv
