-f rtl/dl_common.f
-f rtl/ingress/ingress.f
-f rtl/ted/ted.f
-f rtl/interp/interp.f
-f rtl/mimo/mimo.f
-f rtl/err/err.f
-f rtl/grad/grad.f
-f rtl/foe/foe.f
-f rtl/cpr/cpr.f
-f rtl/frame/frame.f
-f rtl/demap/demap.f
-f rtl/mon/mon.f
-f rtl/csr/csr.f
rtl/dl_top.sv
