rtl/cpr/dl_cpr_sva.sv
