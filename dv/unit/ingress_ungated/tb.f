+define+DL_NO_CLOCK_GATING
+define+DL_REDUCED
-f rtl/dl_common.f
-f rtl/ingress/ingress.f
-f rtl/ingress/sva.f
dv/unit/ingress/tb_ingress.sv
dv/unit/ingress_ungated/tb_ingress_ungated.sv
