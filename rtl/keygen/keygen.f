rtl/common/srg_pkg.sv
rtl/core/srg_core_pkg.sv
rtl/keygen/srg_keygen_pkg.sv
-f rtl/keygen/divstep.f
rtl/keygen/srg_keygen_exec_pkg.sv
rtl/keygen/srg_keygen_sieve.sv
rtl/keygen/srg_keygen_exec_div.sv
rtl/keygen/srg_keygen_exec.sv
rtl/keygen/srg_keygen.sv
