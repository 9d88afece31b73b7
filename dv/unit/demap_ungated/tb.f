+define+DL_NO_CLOCK_GATING
+define+DL_REDUCED
-f rtl/dl_common.f
-f rtl/demap/demap.f
-f rtl/demap/sva.f
dv/unit/demap/tb_demap.sv
dv/unit/demap_ungated/tb_demap_ungated.sv
