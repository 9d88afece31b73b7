rtl/frame/dl_frame_search.sv
rtl/frame/dl_frame_ctl.sv
rtl/frame/dl_frame_vote.sv
rtl/frame/dl_frame_delay.sv
rtl/frame/dl_frame_slip.sv
rtl/frame/dl_frame_path.sv
rtl/frame/dl_frame.sv
