+incdir+dv/guard
rtl/common/srg_pkg.sv
rtl/common/srg_ram_1r1w.sv
rtl/common/srg_fifo.sv
rtl/shared/srg_guard.sv
dv/guard/tb_guard.sv
