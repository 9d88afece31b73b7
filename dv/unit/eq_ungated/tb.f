+define+DL_REDUCED
+define+DL_NO_CLOCK_GATING
-f rtl/dl_common.f
-f rtl/mimo/mimo.f
-f rtl/err/err.f
-f rtl/grad/grad.f
-f rtl/mimo/sva.f
-f rtl/err/sva.f
-f rtl/grad/sva.f
dv/unit/eq/tb_eq.sv
dv/unit/eq_ungated/tb_eq_ungated.sv
