+define+DL_REDUCED
-f rtl/dl_common.f
-f rtl/demap/demap.f
-f rtl/demap/sva.f
dv/unit/demap/tb_demap.sv
