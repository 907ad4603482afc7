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

set_input_delay -clock clk -max $io_max_delay $data_inputs
set_input_delay -clock clk -min $io_min_delay $data_inputs
set_output_delay -clock clk -max $io_max_delay [all_outputs]
set_output_delay -clock clk -min $io_min_delay [all_outputs]

# RESET
# The reset net has no buffers before placement, so the ports in reset_names get no input delay
# here and stay untimed. Once the router has buffered the net, they must get the same delays.
