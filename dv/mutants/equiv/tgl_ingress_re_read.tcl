# Reads one copy of RE ingress, flattened and with its memories in flops. Arguments: RTL folder, name,
# ITER_EN.
set rtl [lindex $argv 0]
set name [lindex $argv 1]
set iter [lindex $argv 2]
source [file dirname [info script]]/rtl_files.tcl
set files [rtl_files $rtl tgl_rtl.f]

# FIFO depth as in tgl_ingress
yosys read_slang --allow-toplevel-iface-ports {*}$files --top tgl_ingress_re -G FIFO_DEPTH=2 -G ITER_EN=$iter
yosys hierarchy -top tgl_ingress_re
yosys proc
yosys flatten
yosys memory
yosys opt -fast

yosys rename tgl_ingress_re $name
