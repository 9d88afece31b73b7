rtl/csr/dl_csr_sva.sv
