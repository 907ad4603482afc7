# Virtual clocks of port delays take the latency of the clock tree from here on, at every step and in
# every constraint file written, because the blocks that such ports face sit on the same tree. A unit
# without a virtual clock is left as it is.
set virtual_clocks {}
foreach clock [all_clocks] {
  if {[llength [get_property $clock sources]] == 0} {
    lappend virtual_clocks $clock
  }
}
if {[llength $virtual_clocks] > 0} {
  align_virtual_clocks -follow $virtual_clocks
}
