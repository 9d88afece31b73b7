rtl/ted/dl_ted_pkg.sv
rtl/ted/dl_ted_detect.sv
rtl/ted/dl_ted_loop.sv
rtl/ted/dl_ted_nco.sv
rtl/ted/dl_ted.sv
