rtl/ingress/dl_ingress_pkg.sv
rtl/ingress/dl_ingress_coef_pkg.sv
rtl/ingress/dl_ingress_dc.sv
rtl/ingress/dl_ingress_sf.sv
rtl/ingress/dl_ingress_iq.sv
rtl/ingress/dl_ingress_skew.sv
rtl/ingress/dl_ingress_agc.sv
rtl/ingress/dl_ingress.sv
