+define+DL_REDUCED
-f rtl/dl_common.f
-f rtl/common/sva.f
-f rtl/err/err.f
-f rtl/err/sva.f
dv/unit/err/tb_err.sv
