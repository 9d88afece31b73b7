rtl/frame/dl_frame_slip.sv
