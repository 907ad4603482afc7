set clk_period 2712.7
set reset_names {rst_n}

# CLOCK
create_clock -name clk -period $clk_period [get_ports clk]

# DATA PORTS
set data_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_full_name $port] ni $reset_names} {
    lappend data_inputs $port
  }
}

# INPUT AND OUTPUT DELAYS
# Ports face registers of the neighbouring blocks. Each side may use 30 % of the period, and the
# minimum stands for the clock-to-output delay of the launching flop.
set io_max_delay [expr {0.3 * $clk_period}]
set io_min_delay 20.0

# The design name is an object in synthesis and a string in timing analysis.
set design [current_design]
catch {set design [get_name $design]}
set final_reduction [expr {$design eq "tgl_lll_final"}]
set qr_array [expr {$design eq "tgl_qrd"}]

# FINAL SIZE REDUCTION
# The final size reduction is laid out alone, but inside tgl_lll its ports are short wires. Its inputs
# come from the engines' flops and its outputs feed the write-back multiplexers in front of them, so
# its ports take the delays of that logic instead of the 30 % shares. They are timed on a virtual
# clock that the router gives the latency of the unit's clock tree, because the engines' flops sit on
# the same tree. The figures are read off the layout estimate of a synthesis of tgl_lll with the unit
# kept as a module. An input group takes the latest time at which the engines deliver it, rounded up
# to 5 ps. Every output takes 1075 ps, the path through the write-back multiplexer from group_we to
# the R flops of an engine (919 ps) with its setup and margins (156 ps). The reset keeps the 30 %
# share. A path from an input to a register then has at least 1882 ps of the period inside the unit,
# a path from a register to an output 1637 ps, and the path from zsum to group_we, which crosses the
# unit, 1362 ps.
if {$final_reduction} {
  create_clock -name engine_clk -period $clk_period
  foreach {group delay} {start 330 n 830 zsum 275 r 430 t 445 tinv 325 recip 300} {
    set_input_delay -clock engine_clk -max $delay [get_ports "$group\[*\]"]
    set_input_delay -clock engine_clk -min $io_min_delay [get_ports "$group\[*\]"]
  }
  set_input_delay -clock clk -max $io_max_delay [get_ports reset]
  set_input_delay -clock clk -min $io_min_delay [get_ports reset]
  set_output_delay -clock engine_clk -max 1075 [all_outputs]
  set_output_delay -clock engine_clk -min $io_min_delay [all_outputs]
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
} else {
  set_input_delay -clock clk -max $io_max_delay $data_inputs
  set_input_delay -clock clk -min $io_min_delay $data_inputs
  set_output_delay -clock clk -max $io_max_delay [all_outputs]
  set_output_delay -clock clk -min $io_min_delay [all_outputs]
}

# RESET
# The reset net has no buffers before placement, so the ports in reset_names get no input delay
# here and stay untimed. Once the router has buffered the net, they must get the same delays.
