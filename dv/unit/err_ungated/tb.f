+define+DL_NO_CLOCK_GATING
+define+DL_REDUCED
-f rtl/dl_common.f
-f rtl/err/err.f
-f rtl/err/sva.f
dv/unit/err/tb_err.sv
dv/unit/err_ungated/tb_err_ungated.sv
