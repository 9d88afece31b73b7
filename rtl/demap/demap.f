rtl/demap/dl_demap_llr.sv
rtl/demap/dl_demap_pack.sv
rtl/demap/dl_demap_fifo.sv
rtl/demap/dl_demap.sv
