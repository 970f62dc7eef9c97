rtl/common/srg_pkg.sv
rtl/common/srg_ram_sp.sv
rtl/common/srg_ram_1r1w.sv
rtl/common/srg_fifo.sv
rtl/common/srg_frame.sv
