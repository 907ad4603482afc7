`verilator_config

// Package constants serve every build, and no single build reads all of them.
lint_off -rule UNUSEDPARAM -file "*rtl/tgl_pkg.sv"
