rtl/cpr/dl_cpr_sva.sv
rtl/cpr/dl_cpr_min_sva.sv
