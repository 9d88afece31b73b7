+define+DL_NO_CLOCK_GATING
+define+DL_REDUCED
-f rtl/dl_common.f
-f rtl/interp/interp.f
-f rtl/interp/sva.f
dv/unit/interp/tb_interp.sv
dv/unit/interp_ungated/tb_interp_ungated.sv
