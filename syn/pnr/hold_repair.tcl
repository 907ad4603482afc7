# HOLD REPAIR WITH MORE BUFFERS
# A unit whose input ports reach macro pins without a register needs several hold buffers on every
# pin at the BC corner, more than the flow's own repair may insert. This pass runs after the clock
# tree with the unit's limit, and the flow's later repairs start from its result.
if {![info exists ::env(PNR_HOLD_BUFFER_PERCENT)] || $::env(PNR_HOLD_BUFFER_PERCENT) eq ""} {
  error "hold_repair.tcl: PNR_HOLD_BUFFER_PERCENT is not set"
}
estimate_parasitics -placement
repair_timing -hold -hold_margin 0 -max_buffer_percent $::env(PNR_HOLD_BUFFER_PERCENT) -verbose
detailed_placement
check_placement -verbose
