rtl/frame/dl_frame_sva.sv
