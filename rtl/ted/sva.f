rtl/ted/dl_ted_sva.sv
