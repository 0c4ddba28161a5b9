-f rtl/tmg_large.f
-f rtl/tmg_chk.f
+incdir+dv/tb
dv/tb/tmg_tb_pkg.sv
dv/tb/tb.sv
