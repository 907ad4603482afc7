`verilator_config

// Package constants serve every build, and no single build reads all of them.
lint_off -rule UNUSEDPARAM -file "*rtl/tgl_pkg.sv"

// Registers are word aligned, so the byte address bits below the word are ignored.
lint_off -rule UNUSEDSIGNAL -file "*rtl/tgl_regs.sv" -match "*'s_axil_araddr'[1:0]*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/tgl_regs.sv" -match "*'aw_addr'[1:0]*"

// The strobed write word serves the control and clear registers, whose fields end below bit 12.
lint_off -rule UNUSEDSIGNAL -file "*rtl/tgl_regs.sv" -match "*'written'[31:12]*"

// AXI protection attributes do not change how an access is served.
lint_off -rule UNUSEDSIGNAL -file "*rtl/tgl_top.sv" -match "*'s_axil_awprot'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/tgl_top.sv" -match "*'s_axil_arprot'*"

// Interfaces carry the whole sideband and header to every unit, and each unit reads only its own fields.
lint_off -rule UNUSEDSIGNAL -file "*rtl/tgl_*_if.sv"

// The PRB count of a bank only bounds the ingress checker, which the lint build does not read.
lint_off -rule UNUSEDPARAM -file "*rtl/tgl_ingress.sv" -match "*'NUM_PRB_P'*"

// The steps ahead of the rounding leave only y to read, and their x is not needed after the last step.
lint_off -rule UNUSEDSIGNAL -file "*rtl/tgl_invsqrt.sv" -match "*'tail'*"
