-f rtl/srg_top.f
+incdir+dv/top
dv/keygen/kg_monitor.sv
dv/top/tb_top.sv
