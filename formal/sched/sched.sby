[tasks]
bmc
cover
bound

[options]
bmc: mode bmc
bmc: depth 20
cover: mode cover
cover: depth 30
bound: mode prove
bound: depth 8

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla
bound: smtbmc bitwuzla

[script]
bound: read_slang -D SYNTHESIS -D BOUND_ONLY srg_pkg.sv srg_keygen_pkg.sv srg_sched_pkg.sv ram_1r1w_formal.sv srg_sched_queue.sv srg_sched_deficit.sv srg_sched_ready.sv srg_sched_sub.sv srg_sched_pick.sv srg_sched_crt.sv srg_sched_done.sv srg_sched.sv sched_formal.sv --top sched_formal
~bound: read_slang -D SYNTHESIS srg_pkg.sv srg_keygen_pkg.sv srg_sched_pkg.sv ram_1r1w_formal.sv srg_sched_queue.sv srg_sched_deficit.sv srg_sched_ready.sv srg_sched_sub.sv srg_sched_pick.sv srg_sched_crt.sv srg_sched_done.sv srg_sched.sv sched_formal.sv --top sched_formal
prep -top sched_formal

[files]
../../rtl/common/srg_pkg.sv
../../rtl/keygen/srg_keygen_pkg.sv
../../rtl/shared/srg_sched_pkg.sv
ram_1r1w_formal.sv
../../rtl/shared/srg_sched_queue.sv
../../rtl/shared/srg_sched_deficit.sv
../../rtl/shared/srg_sched_ready.sv
../../rtl/shared/srg_sched_sub.sv
../../rtl/shared/srg_sched_pick.sv
../../rtl/shared/srg_sched_crt.sv
../../rtl/shared/srg_sched_done.sv
../../rtl/shared/srg_sched.sv
sched_formal.sv
