-f rtl/dl_common.f
dv/unit/ram/tb_ram_port.sv
dv/unit/ram/tb_ram.sv
