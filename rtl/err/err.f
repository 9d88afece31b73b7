rtl/err/dl_err_trig.sv
rtl/err/dl_err.sv
