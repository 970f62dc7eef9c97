[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 28

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS srg_pkg.sv srg_keygen_pkg.sv srg_sched_pkg.sv ram_jobs_formal.sv srg_sched_queue.sv srg_sched_deficit.sv srg_sched_ready.sv srg_sched_sub.sv srg_sched_pick.sv srg_sched_crt.sv srg_sched_done.sv srg_sched.sv sched_formal.sv --top sched_formal
prep -top sched_formal

[files]
../../rtl/common/srg_pkg.sv
../../rtl/keygen/srg_keygen_pkg.sv
../../rtl/shared/srg_sched_pkg.sv
ram_jobs_formal.sv
../../rtl/shared/srg_sched_queue.sv
../../rtl/shared/srg_sched_deficit.sv
../../rtl/shared/srg_sched_ready.sv
../../rtl/shared/srg_sched_sub.sv
../../rtl/shared/srg_sched_pick.sv
../../rtl/shared/srg_sched_crt.sv
../../rtl/shared/srg_sched_done.sv
../../rtl/shared/srg_sched.sv
sched_formal.sv
