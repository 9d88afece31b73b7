-f rtl/common/sva.f
-f rtl/ingress/sva.f
-f rtl/ted/sva.f
-f rtl/interp/sva.f
-f rtl/mimo/sva.f
-f rtl/err/sva.f
-f rtl/grad/sva.f
-f rtl/foe/sva.f
-f rtl/cpr/sva.f
-f rtl/frame/sva.f
-f rtl/demap/sva.f
-f rtl/mon/sva.f
-f rtl/csr/sva.f
