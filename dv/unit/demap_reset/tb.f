+define+DL_REDUCED
-f rtl/dl_common.f
-f rtl/demap/demap.f
dv/unit/demap_reset/tb_demap_reset.sv
