rtl/common/srg_pkg.sv
rtl/core/srg_core_pkg.sv
rtl/core/srg_mult32_pipe.sv
rtl/core/srg_mmul_pe.sv
rtl/core/srg_mmul_quotient.sv
rtl/core/srg_mmul.sv
