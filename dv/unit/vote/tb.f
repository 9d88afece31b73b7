-f rtl/dl_common.f
rtl/frame/dl_frame_vote.sv
dv/unit/vote/tb_vote.sv
