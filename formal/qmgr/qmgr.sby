[tasks]
once
order
cover

[options]
once: mode bmc
once: depth 24
order: mode bmc
order: depth 10
cover: mode cover
cover: depth 24

[engines]
~order: smtbmc yices
order: smtbmc bitwuzla

[script]
order: read_slang -D SYNTHESIS -D ONE_ACTIVE -f files.f --top qmgr_formal
~order: read_slang -D SYNTHESIS -f files.f --top qmgr_formal
prep -top qmgr_formal

[files]
files.f
../../rtl/common/srg_pkg.sv
../../rtl/core/srg_core_pkg.sv
../../rtl/host/srg_qmgr_pkg.sv
../../rtl/host/srg_qmgr_window.sv
../../rtl/host/srg_qmgr_cost.sv
../../rtl/host/srg_qmgr_read.sv
../../rtl/host/srg_qmgr_validate.sv
../../rtl/host/srg_qmgr_stage.sv
../../rtl/host/srg_qmgr_writer_pkg.sv
../../rtl/host/srg_qmgr_writer_burst.sv
../../rtl/host/srg_qmgr_writer.sv
../../rtl/host/srg_qmgr.sv
../sched/ram_1r1w_formal.sv
qmgr_formal.sv
