rtl/foe/dl_foe_sva.sv
