rtl/ingress/dl_ingress_sva.sv
