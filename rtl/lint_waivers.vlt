`verilator_config

// Package constants serve every build, and no single build reads all of them.
lint_off -rule UNUSEDPARAM -file "*rtl/tgl_pkg.sv"

// Registers are word aligned, so the byte address bits below the word are ignored.
lint_off -rule UNUSEDSIGNAL -file "*rtl/tgl_regs.sv" -match "*'s_axil_araddr'[1:0]*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/tgl_regs.sv" -match "*'aw_addr'[1:0]*"

// The strobed write word serves the control and clear registers, whose fields end below bit 12.
lint_off -rule UNUSEDSIGNAL -file "*rtl/tgl_regs.sv" -match "*'written'[31:12]*"
