[tasks]
local
once
order
reach
cover

[options]
local: mode prove
once: mode prove
once: depth 2
order: mode bmc
order: depth 26
reach: mode bmc
reach: depth 33
reach: expect fail
cover: mode cover
cover: depth 24

[engines]
local: abc pdr
once: smtbmc bitwuzla
order: abc bmc3
reach: abc bmc3
cover: smtbmc yices

[script]
local: read_slang -D SYNTHESIS -D LOCAL_ONLY -f files.f --top qmgr_formal
once: read_slang -D SYNTHESIS -D ONCE -D ALL_WINDOWS -f files.f --top qmgr_formal
order: read_slang -D SYNTHESIS -D ONE_ACTIVE -f files.f --top qmgr_formal
reach: read_slang -D SYNTHESIS -D REACH -f files.f --top qmgr_formal
cover: read_slang -D SYNTHESIS -f files.f --top qmgr_formal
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
../../rtl/host/srg_qmgr_fetch.sv
../../rtl/host/srg_qmgr_offer.sv
../../rtl/host/srg_qmgr_zero.sv
../../rtl/host/srg_qmgr_ring.sv
../../rtl/host/srg_qmgr.sv
ram_1r1w_formal.sv
qmgr_formal.sv
