rtl/common/srg_pkg.sv
rtl/keygen/srg_keygen_pkg.sv
rtl/shared/srg_sched_pkg.sv
rtl/shared/srg_sched_deficit.sv
rtl/shared/srg_sched_queue.sv
rtl/shared/srg_sched_ready.sv
rtl/shared/srg_sched_sub.sv
rtl/shared/srg_sched_pick.sv
rtl/shared/srg_sched_crt.sv
rtl/shared/srg_sched_done.sv
rtl/shared/srg_sched.sv
rtl/shared/srg_keystore_pkg.sv
rtl/shared/srg_keystore_access.sv
rtl/shared/srg_keystore_records.sv
rtl/shared/srg_keystore_overlap.sv
rtl/shared/srg_keystore_search.sv
rtl/shared/srg_keystore_engine.sv
rtl/shared/srg_keystore.sv
rtl/shared/srg_entropy.sv
rtl/shared/srg_guard.sv
