# FLOORPLAN OF THE SWAP LOOP'S PINS
# The pins follow a floorplan of the engine in which the swap loop sat in its middle unrotated, so each
# edge of the loop faced one channel of the engine and the array that the engine kept there. The rows
# of R split over the west and east edges, T takes the north edge by rows and inverse T the south edge
# by columns, because each write bus of the loop is indexed that way and stays beside the words it
# writes. The engine now keeps the arrays and the loop in its core block, and only the loop's own row
# uses this plan.
set ::lll_dim 16
set ::lll_word_width 16
set ::lll_r_width 18
set ::lll_t_width 16
set ::lll_recip_width 24

# $bus[low] to $bus[low + width - 1]
proc lll_bits {bus low width} {
  set bits {}
  for {set bit $low} {$bit < $low + $width} {incr bit} {
    lappend bits "$bus\[$bit\]"
  }
  return $bits
}

# The words of one row of R with the buses that write that row
proc lll_r_row {row} {
  set row_width [expr {$::lll_dim * $::lll_r_width}]
  set bits [lll_bits r [expr {$row * $row_width}] $row_width]
  foreach bus {reduce_r_col swap_r_left swap_r_right} {
    lappend bits {*}[lll_bits $bus [expr {$row * $::lll_r_width}] $::lll_r_width]
  }
  return $bits
}

# The words of one row of T with the buses that write that row
proc lll_t_row {row} {
  set row_width [expr {$::lll_dim * $::lll_t_width}]
  set bits [lll_bits t [expr {$row * $row_width}] $row_width]
  foreach bus {reduce_t_col swap_t_left swap_t_right} {
    lappend bits {*}[lll_bits $bus [expr {$row * $::lll_t_width}] $::lll_t_width]
  }
  return $bits
}

# The words of one column of inverse T with the buses that write that column
proc lll_tinv_column {column} {
  set bits {}
  for {set row 0} {$row < $::lll_dim} {incr row} {
    lappend bits {*}[lll_bits tinv [expr {($row * $::lll_dim + $column) * $::lll_t_width}] $::lll_t_width]
  }
  foreach bus {reduce_tinv_row swap_tinv_upper swap_tinv_lower} {
    lappend bits {*}[lll_bits $bus [expr {$column * $::lll_t_width}] $::lll_t_width]
  }
  return $bits
}

# Groups of the loop's pins on one edge, in order of rising coordinate along it
proc lll_loop_groups {edge} {
  set half [expr {$::lll_dim / 2}]
  set groups {}
  switch $edge {
    left {
      for {set row 0} {$row < $half} {incr row} {
        lappend groups [lll_r_row $row]
      }
      lappend groups [lll_bits swap_r_upper 0 [expr {$::lll_dim * $::lll_r_width}]]
    }
    right {
      for {set row $half} {$row < $::lll_dim} {incr row} {
        lappend groups [lll_r_row $row]
      }
      lappend groups [lll_bits swap_r_lower 0 [expr {$::lll_dim * $::lll_r_width}]]
    }
    top {
      for {set row 0} {$row < $::lll_dim} {incr row} {
        lappend groups [lll_t_row $row]
      }
      lappend groups [concat [lll_bits recip 0 [expr {$::lll_dim * $::lll_recip_width}]] \
        [lll_bits recip_upper 0 $::lll_recip_width] [lll_bits recip_lower 0 $::lll_recip_width]]
    }
    bottom {
      lappend groups [concat [lll_bits d 0 [expr {$::lll_dim * $::lll_word_width}]] \
        [lll_bits swap_d_upper 0 $::lll_word_width] [lll_bits swap_d_lower 0 $::lll_word_width]]
      for {set column 0} {$column < $::lll_dim} {incr column} {
        lappend groups [lll_tinv_column $column]
      }
      lappend groups [concat log_valid log_ready [lll_bits log_k 0 4] \
        [lll_bits log_cg 0 $::lll_word_width] [lll_bits log_sg 0 $::lll_word_width]]
    }
  }
  return $groups
}
