srg_pkg.sv
srg_core_pkg.sv
srg_qmgr_pkg.sv
srg_qmgr_window.sv
srg_qmgr_writer_pkg.sv
srg_qmgr_writer_burst.sv
srg_qmgr_writer.sv
ram_1r1w_free.sv
qmgr_writer_bound.sv
