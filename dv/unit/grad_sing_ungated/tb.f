+define+DL_REDUCED
+define+DL_NO_CLOCK_GATING
-f rtl/dl_common.f
-f rtl/common/sva.f
-f rtl/mimo/mimo.f
-f rtl/grad/grad.f
-f rtl/mimo/sva.f
-f rtl/grad/sva.f
dv/unit/grad_sing/tb_grad_sing.sv
dv/unit/grad_sing_ungated/tb_grad_sing_ungated.sv
