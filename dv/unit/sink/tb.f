+define+DL_REDUCED
-f rtl/dl_common.f
+incdir+dv/tb
dv/tb/dl_tb_apb_if.sv
dv/tb/dl_tb_pkg.sv
dv/unit/sink/tb_sink.sv
