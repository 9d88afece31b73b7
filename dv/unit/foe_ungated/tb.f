+define+DL_NO_CLOCK_GATING
+define+DL_REDUCED
-f rtl/dl_common.f
-f rtl/foe/foe.f
-f rtl/foe/sva.f
dv/unit/cpr/tb_cpr_model.sv
dv/unit/foe/tb_foe.sv
dv/unit/foe_ungated/tb_foe_ungated.sv
