dv/unit/qrd/tb_qrd_arith.sv
dv/unit/qrd/tb_qrd.sv
