+define+DL_NO_CLOCK_GATING
+define+DL_REDUCED
-f rtl/dl_common.f
-f rtl/mon/mon.f
-f rtl/csr/csr.f
-f rtl/mon/sva.f
-f rtl/csr/sva.f
dv/unit/csr/tb_csr.sv
dv/unit/csr_ungated/tb_csr_ungated.sv
