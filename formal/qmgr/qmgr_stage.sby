[tasks]
fetch
validate
offer
zero
read
stage
writer
stage_cover
writer_cover

[options]
validate: mode prove
validate: depth 4

offer: mode prove
offer: depth 24

zero: mode prove
zero: depth 24

read: mode prove
read: depth 1

stage: mode prove
stage: depth 4

writer: mode prove
writer: depth 6

stage_cover: mode cover
stage_cover: depth 16
writer_cover: mode cover
writer_cover: depth 24

fetch: mode prove
fetch: depth 2

[engines]
fetch: smtbmc bitwuzla
validate: smtbmc yices
offer: smtbmc yices
zero: smtbmc bitwuzla
read: smtbmc bitwuzla
stage: smtbmc bitwuzla
writer: smtbmc bitwuzla
stage_cover: smtbmc bitwuzla
writer_cover: smtbmc yices

[script]
validate: read_slang -D SYNTHESIS -f files_validate.f --top qmgr_validate_bound
validate: prep -top qmgr_validate_bound
offer: read_slang -D SYNTHESIS -D BOUND_TAKE=20 -f files_offer.f --top qmgr_offer_bound
offer: prep -top qmgr_offer_bound
zero: read_slang -D SYNTHESIS -D BOUND_OFFER=21 -f files_zero.f --top qmgr_zero_bound
zero: prep -top qmgr_zero_bound
read: read_slang -D SYNTHESIS -f files_read.f --top qmgr_read_bound
read: prep -top qmgr_read_bound
stage: read_slang -D SYNTHESIS -f files_stage.f --top qmgr_stage_bound
stage: prep -top qmgr_stage_bound
writer: read_slang -D SYNTHESIS -f files_writer.f --top qmgr_writer_bound
writer: prep -top qmgr_writer_bound
stage_cover: read_slang -D SYNTHESIS -f files_stage.f --top qmgr_stage_bound
stage_cover: prep -top qmgr_stage_bound
writer_cover: read_slang -D SYNTHESIS -f files_writer.f --top qmgr_writer_bound
writer_cover: prep -top qmgr_writer_bound
fetch: read_slang -D SYNTHESIS -f files_fetch.f --top qmgr_fetch_bound
fetch: prep -top qmgr_fetch_bound

[files]
files_validate.f
../../rtl/common/srg_pkg.sv
../../rtl/core/srg_core_pkg.sv
../../rtl/host/srg_qmgr_pkg.sv
../../rtl/host/srg_qmgr_window.sv
../../rtl/host/srg_qmgr_cost.sv
../../rtl/host/srg_qmgr_validate.sv
ram_1r1w_free.sv
qmgr_validate_bound.sv
files_offer.f
../../rtl/host/srg_qmgr_offer.sv
qmgr_offer_bound.sv
files_zero.f
../../rtl/host/srg_qmgr_zero.sv
qmgr_zero_bound.sv
files_read.f
../../rtl/host/srg_qmgr_read.sv
qmgr_read_bound.sv
files_stage.f
../../rtl/host/srg_qmgr_stage.sv
qmgr_stage_bound.sv
files_writer.f
../../rtl/host/srg_qmgr_writer_pkg.sv
../../rtl/host/srg_qmgr_writer_burst.sv
../../rtl/host/srg_qmgr_writer.sv
qmgr_writer_bound.sv
files_fetch.f
../../rtl/host/srg_qmgr_fetch.sv
qmgr_fetch_bound.sv
