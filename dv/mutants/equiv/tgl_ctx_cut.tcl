# Reads one copy of the context store, cuts the tree read schedule and keeps the tree-load valid
# bits as its only outputs. Arguments: RTL folder, name.
set rtl [lindex $argv 0]
set name [lindex $argv 1]
source [file dirname [info script]]/rtl_files.tcl
set files [rtl_files $rtl {tgl_rtl.f tgl_macros_sim.f}]

# The memories only carry data, so their wrapper is left empty.
yosys read_slang --allow-toplevel-iface-ports --blackboxed-module tgl_ram_sp {*}$files --top tgl_ctx
yosys hierarchy -top tgl_ctx
yosys proc
yosys flatten
yosys delete t:*tgl_ram_sp*

# SCHEDULE CUT
# The fault has no path back into the load scheduler, whose state is reset, so both copies issue
# the same tree reads after a reset and the reads can be a shared free input.
yosys cd tgl_ctx
yosys rename tree_read cut_tree_read
yosys rename tree_rlevel cut_tree_rlevel
yosys expose -input w:cut_*
yosys cd ..
yosys delete -port o:* o:kb_ld.valid %d
yosys opt_clean
yosys memory
yosys opt -fast
yosys rename tgl_ctx $name
