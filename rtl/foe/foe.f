rtl/foe/dl_step_delay.sv
rtl/foe/dl_sincos_table.sv
rtl/foe/dl_sincos.sv
rtl/foe/dl_derotate.sv
rtl/foe/dl_cordic_vec.sv
rtl/foe/dl_foe_tree.sv
rtl/foe/dl_foe_da.sv
rtl/foe/dl_foe_det.sv
rtl/foe/dl_foe_ksb.sv
rtl/foe/dl_foe.sv
