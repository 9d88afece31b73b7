rtl/common/dl_cfg_lane_sva.sv
