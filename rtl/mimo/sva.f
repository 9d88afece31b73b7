rtl/mimo/dl_mimo_sva.sv
