`verilator_config

// Line and branch points are counted on the design only. The cover properties of the checkers and the
// covergroup of the testbench are user points, which these lines leave on.
coverage_off -file "*rtl/*_check.sv"
coverage_off -file "*rtl/macros/*"
coverage_off -file "*formal/*"
coverage_off -file "*dv/*"
coverage_off -file "*build/*"
