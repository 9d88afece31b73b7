rtl/demap/dl_demap_sva.sv
