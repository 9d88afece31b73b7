+define+DL_NO_CLOCK_GATING
+define+DL_REDUCED
-f rtl/dl_common.f
-f rtl/mon/mon.f
-f rtl/mon/sva.f
dv/unit/mon/tb_mon.sv
dv/unit/mon_ungated/tb_mon_ungated.sv
