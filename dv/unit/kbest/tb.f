dv/unit/kbest/tb_kbest.sv
