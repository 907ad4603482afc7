# NETS
add_global_connection -net VDD -inst_pattern .* -pin_pattern {^VDD$} -power
add_global_connection -net VSS -inst_pattern .* -pin_pattern {^VSS$} -ground
set_voltage_domain -name CORE -power VDD -ground VSS

# LAYERS
# The grid rises to the highest routing layer, and a unit that is itself a block has its power pins
# there. The ring takes the two highest layers, one of each direction.
set tech [ord::get_db_tech]
set top_layer [$tech findLayer $::env(MAX_ROUTING_LAYER)]
set top_level [$top_layer getRoutingLevel]
set stripe_layers {}
for {set level 5} {$level <= $top_level} {incr level} {
  lappend stripe_layers [[$tech findRoutingLayer $level] getName]
}
set ring_layers [lrange $stripe_layers end-1 end]
set stripe_width [dict create M5 0.12 M6 0.288 M7 0.288]
set stripe_spacing [dict create M5 0.072 M6 0.096 M7 0.096]
set stripe_pitch [dict create M5 2.16 M6 4.32 M7 8.64]
set stripe_offset [dict create M5 1.5 M6 1.504 M7 1.504]

# CORE GRID
if {$::env(PNR_POWER_PINS)} {
  define_pdn_grid -name core -voltage_domains CORE -pins [lindex $stripe_layers end]
} else {
  define_pdn_grid -name core -voltage_domains CORE
}
add_pdn_ring -grid core -layers $ring_layers \
  -widths [lmap layer $ring_layers {dict get $stripe_width $layer}] \
  -spacings [lmap layer $ring_layers {dict get $stripe_spacing $layer}] -core_offset 0.084
add_pdn_stripe -grid core -layer M1 -width 0.018 -pitch 0.54 -offset 0 -followpins
add_pdn_stripe -grid core -layer M2 -width 0.018 -pitch 0.54 -offset 0 -followpins
foreach layer $stripe_layers {
  add_pdn_stripe -grid core -layer $layer -width [dict get $stripe_width $layer] \
    -spacing [dict get $stripe_spacing $layer] -pitch [dict get $stripe_pitch $layer] -offset [dict get $stripe_offset $layer] \
    -extend_to_core_ring
}
add_pdn_connect -grid core -layers {M1 M2}
add_pdn_connect -grid core -layers {M2 M5}
foreach lower [lrange $stripe_layers 0 end-1] upper [lrange $stripe_layers 1 end] {
  add_pdn_connect -grid core -layers [list $lower $upper]
}

# BLOCK GRIDS
# A block obstructs the layers up to its power pins, and the core stripes of the layer above pass
# over it. Blocks are grouped by the layer of their pins.
set blocks_by_layer [dict create]
foreach master [concat {*}[lmap library [[ord::get_db] getLibs] {$library getMasters}]] {
  if {![$master isBlock]} {
    continue
  }
  set pin_level 0
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] ni {POWER GROUND}} {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        set layer [$box getTechLayer]
        if {$layer ne "NULL" && [$layer getRoutingLevel] > $pin_level} {
          set pin_level [$layer getRoutingLevel]
        }
      }
    }
  }
  if {$pin_level == 0 || $pin_level >= $top_level} {
    error "pdn.tcl: block [$master getName] has no power pins below the top routing layer"
  }
  dict lappend blocks_by_layer [[$tech findRoutingLayer $pin_level] getName] [$master getName]
}
set halo [list $::env(MACRO_ROWS_HALO_X) $::env(MACRO_ROWS_HALO_Y) $::env(MACRO_ROWS_HALO_X) \
  $::env(MACRO_ROWS_HALO_Y)]
dict for {layer masters} $blocks_by_layer {
  set upper [[$tech findRoutingLayer [expr {[[$tech findLayer $layer] getRoutingLevel] + 1}]] getName]
  define_pdn_grid -macro -cells $masters -halo $halo -voltage_domains CORE -name blocks_$layer
  add_pdn_connect -grid blocks_$layer -layers [list $layer $upper]
}
