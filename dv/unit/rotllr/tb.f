dv/unit/rotllr/tb_rot.sv
dv/unit/rotllr/tb_llr.sv
dv/unit/rotllr/tb_rotllr.sv
