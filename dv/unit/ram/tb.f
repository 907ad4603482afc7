dv/unit/ram/tb_ram_shape.sv
dv/unit/ram/tb_ram.sv
