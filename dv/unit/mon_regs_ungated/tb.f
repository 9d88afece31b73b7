+define+DL_NO_CLOCK_GATING
+define+DL_REDUCED
-f rtl/dl_common.f
-f rtl/mon/mon.f
-f rtl/mon/sva.f
dv/unit/mon_regs/tb_mon_regs.sv
dv/unit/mon_regs_ungated/tb_mon_regs_ungated.sv
