+define+DL_REDUCED
-f rtl/dl_common.f
-f rtl/common/sva.f
-f rtl/foe/foe.f
-f rtl/cpr/cpr.f
-f rtl/cpr/sva.f
dv/unit/cpr/tb_cpr_model.sv
dv/unit/cpr/tb_cpr.sv
dv/unit/cpr_lane/tb_cpr_lane.sv
