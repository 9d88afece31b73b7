rtl/mimo/dl_mimo_tree.sv
rtl/mimo/dl_mimo_window.sv
rtl/mimo/dl_mimo.sv
