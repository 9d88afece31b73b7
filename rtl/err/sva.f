rtl/err/dl_err_sva.sv
