build/header/tb_regs_header_pkg.sv
dv/unit/regs/tb_regs.sv
