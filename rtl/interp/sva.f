rtl/interp/dl_interp_sva.sv
rtl/interp/dl_interp_nco_sva.sv
