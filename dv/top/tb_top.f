-f rtl/srg_top.f
+incdir+dv/top
dv/top/tb_top.sv
