rtl/cpr/dl_cpr_window.sv
rtl/cpr/dl_cpr_unwrap.sv
rtl/cpr/dl_cpr.sv
