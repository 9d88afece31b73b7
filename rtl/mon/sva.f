rtl/mon/dl_mon_sva.sv
