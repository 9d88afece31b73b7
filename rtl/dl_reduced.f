+define+DL_REDUCED
-f rtl/dl_rtl.f
