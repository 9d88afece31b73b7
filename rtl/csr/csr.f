rtl/csr/dl_csr_shadow.sv
rtl/csr/dl_csr_commit.sv
rtl/csr/dl_csr_tap.sv
rtl/csr/dl_csr_pilot.sv
rtl/csr/dl_csr.sv
