-f rtl/dl_rtl.f
