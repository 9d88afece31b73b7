rtl/interp/dl_interp_kernel_pkg.sv
rtl/interp/dl_interp_farrow.sv
rtl/interp/dl_interp_pair.sv
rtl/interp/dl_interp_req.sv
rtl/interp/dl_interp_gbx.sv
rtl/interp/dl_interp.sv
