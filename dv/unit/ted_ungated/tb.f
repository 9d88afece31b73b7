+define+DL_NO_CLOCK_GATING
+define+DL_REDUCED
-f rtl/dl_common.f
-f rtl/ted/ted.f
-f rtl/ted/sva.f
dv/unit/ted/tb_ted.sv
dv/unit/ted_ungated/tb_ted_ungated.sv
