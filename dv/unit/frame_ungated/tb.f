+define+DL_NO_CLOCK_GATING
+define+DL_REDUCED
-f rtl/dl_common.f
-f rtl/frame/frame.f
-f rtl/frame/sva.f
dv/unit/frame/tb_frame.sv
dv/unit/frame_ungated/tb_frame_ungated.sv
