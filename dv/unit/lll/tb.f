dv/tb/tb_prep_monitor.sv
dv/unit/lll/tb_lll.sv
