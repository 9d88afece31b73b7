-f rtl/dl_rtl.f
-f rtl/dl_sva.f
+incdir+dv/tb
+incdir+dv/top
dv/tb/dl_tb_apb_if.sv
dv/tb/dl_tb_pkg.sv
dv/top/tb_top.sv
dv/top/tb_top_cov.sv
