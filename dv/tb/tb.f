+incdir+dv/tb
dv/tb/tb_pkg.sv
dv/tb/tb_sys_if.sv
dv/tb/tb_axil_if.sv
dv/tb/tb_axis_if.sv
dv/tb/tb_port_checker.sv
dv/tb/tb_job_checker.sv
dv/tb/tb_prep_timer.sv
dv/tb/tb_write_hold.sv
dv/tb/tb_prep_monitor.sv
dv/tb/tb_admission_monitor.sv
dv/tb/tb_top.sv
