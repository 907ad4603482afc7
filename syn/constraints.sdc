set clk_period 2712.7
set reset_names {rst_n}

# CLOCK
create_clock -name clk -period $clk_period [get_ports clk]

# The design name is an object in synthesis and a string in timing analysis.
set design [current_design]
catch {set design [get_name $design]}

# RESET
# Inside a unit the reset is an unbuffered net to every register before placement, so the ports in
# reset_names get no input delay there, and the layout flow gives them the delays of the data ports
# once the router has buffered the net. In tgl_top the reset drives only the units' reset registers
# and the gates of the port handshakes, so it is timed like the data ports.
set reset_timed [expr {$design eq "tgl_top"}]

# DATA PORTS
set data_inputs {}
foreach port [all_inputs -no_clocks] {
  if {$reset_timed || [get_full_name $port] ni $reset_names} {
    lappend data_inputs $port
  }
}

# INPUT AND OUTPUT DELAYS
# Ports face registers of the neighbouring blocks. Each side may use 30 % of the period, and the
# minimum stands for the clock-to-output delay of the launching flop.
set io_max_delay [expr {0.3 * $clk_period}]
set io_min_delay 20.0

set final_reduction [expr {$design eq "tgl_lll_final"}]
set qr_array [expr {$design eq "tgl_qrd"}]
set reduction_engine [expr {$design in {tgl_lll_engine tgl_lll_core}}]

# FINAL SIZE REDUCTION
# The final size reduction is laid out alone, but inside tgl_lll its ports are short wires. Its inputs
# come from the engines' flops and its outputs feed the write-back multiplexers in front of them, so
# its ports take the delays of that logic instead of the 30 % shares. They are timed on a virtual
# clock that the router gives the latency of the unit's clock tree, because the engines' flops sit on
# the same tree. The figures come from make lll-final-budgets, which synthesizes tgl_lll with the unit
# as a box timed at its pins. An input group takes the latest arrival at its pins, and an output group
# the time from its pins to the engines' flops with their setup and the synthesis margin of 5 % of the
# period, each rounded up to 5 ps. A figure is the largest need of the runs that
# doc/design.rst (Final size reduction) lists, because the engine's output register, the wider words and the
# clean-up hand-over moved the needs by up to 95 ps. The reset keeps the 30 % share. The
# longest output figure is that of group_j, whose row and column compares select every word of the
# write-back multiplexers.
if {$final_reduction} {
  create_clock -name engine_clk -period $clk_period
  foreach {group delay} {start 115 n 330 r 245 t 190 tinv 190 recip 145} {
    set_input_delay -clock engine_clk -max $delay [get_ports "$group\[*\]"]
    set_input_delay -clock engine_clk -min $io_min_delay [get_ports "$group\[*\]"]
  }
  set_input_delay -clock clk -max $io_max_delay [get_ports reset]
  set_input_delay -clock clk -min $io_min_delay [get_ports reset]
  foreach {group delay} {done 520 overflow 290 degenerate 270 group_we 1320 group_j 1390 group_r 350
      group_t 355 group_tinv_row 355} {
    set_output_delay -clock engine_clk -max $delay [get_ports "$group\[*\]"]
    set_output_delay -clock engine_clk -min $io_min_delay [get_ports "$group\[*\]"]
  }
} elseif {$qr_array} {
  # QR ARRAY
  # The clock tree of the QR array reaches its registers about 620 ps late at the slow corner, and
  # against the real clock the 20 ps minimum then took 12,000 to 14,000 hold buffers on the inputs.
  # The flops of channel ingress and of the reduction that face its ports sit on the same tree, so
  # the ports keep the 30 % shares on a virtual clock that the router gives the tree's latency.
  create_clock -name array_clk -period $clk_period
  set_input_delay -clock array_clk -max $io_max_delay $data_inputs
  set_input_delay -clock array_clk -min $io_min_delay $data_inputs
  set_output_delay -clock array_clk -max $io_max_delay [all_outputs]
  set_output_delay -clock array_clk -min $io_min_delay [all_outputs]
} elseif {$reduction_engine} {
  # REDUCTION ENGINE
  # The engine's ports face the flops of the final size reduction and the dispatch, and its core's
  # ports face the engine's own flops, all on the same clock tree, so the data ports keep the 30 %
  # shares on a virtual clock. The layout moves these delays onto the clock of the unit's own
  # registers at each corner (PNR_CORNER_PORTS in syn/pnr/units.mk). The reset stays on the clock.
  create_clock -name engine_clk -period $clk_period
  set engine_inputs {}
  foreach port $data_inputs {
    if {[get_full_name $port] ne "reset"} {
      lappend engine_inputs $port
    }
  }
  set_input_delay -clock engine_clk -max $io_max_delay $engine_inputs
  set_input_delay -clock engine_clk -min $io_min_delay $engine_inputs
  set_input_delay -clock clk -max $io_max_delay [get_ports reset]
  set_input_delay -clock clk -min $io_min_delay [get_ports reset]
  set_output_delay -clock engine_clk -max $io_max_delay [all_outputs]
  set_output_delay -clock engine_clk -min $io_min_delay [all_outputs]
} else {
  set_input_delay -clock clk -max $io_max_delay $data_inputs
  set_input_delay -clock clk -min $io_min_delay $data_inputs
  set_output_delay -clock clk -max $io_max_delay [all_outputs]
  set_output_delay -clock clk -min $io_min_delay [all_outputs]
}
