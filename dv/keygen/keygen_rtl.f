rtl/keygen/srg_keygen_exec_pkg.sv
rtl/keygen/srg_keygen_sieve.sv
rtl/keygen/srg_keygen_exec_div.sv
rtl/keygen/srg_keygen_exec.sv
rtl/keygen/srg_keygen.sv
