+define+DL_REDUCED
-f rtl/dl_common.f
-f rtl/common/sva.f
-f rtl/mimo/mimo.f
-f rtl/err/err.f
-f rtl/grad/grad.f
-f rtl/mimo/sva.f
-f rtl/err/sva.f
-f rtl/grad/sva.f
dv/unit/eq/tb_eq.sv
