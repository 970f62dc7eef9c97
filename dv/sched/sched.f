+incdir+dv/sched
rtl/common/srg_pkg.sv
rtl/keygen/srg_keygen_pkg.sv
rtl/common/srg_ram_1r1w.sv
rtl/common/srg_fifo.sv
rtl/shared/srg_sched_pkg.sv
rtl/shared/srg_sched_queue.sv
rtl/shared/srg_sched_deficit.sv
rtl/shared/srg_sched_ready.sv
rtl/shared/srg_sched_sub.sv
rtl/shared/srg_sched_pick.sv
rtl/shared/srg_sched_crt.sv
rtl/shared/srg_sched_done.sv
rtl/shared/srg_sched.sv
rtl/shared/srg_guard.sv
dv/sched/sched_props.sv
dv/sched/tb_sched.sv
