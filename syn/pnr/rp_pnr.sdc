# ============================================================================
# rp_pnr.sdc : clock and port timing for layout runs
# ============================================================================
# Times are in picoseconds, the unit of the ASAP7 cell libraries.

# ============================================================================
# Clock
# ============================================================================
set clock_period     2600
set input_delay_max  500
set input_delay_min  50
set output_delay_max 500
set output_delay_min 50

create_clock -name clk -period $clock_period [get_ports clk]

# ============================================================================
# Ports
# ============================================================================
set clock_port  [get_ports clk]
set reset_port  [get_ports rst_n]
set data_inputs [lsearch -inline -all -not -exact [all_inputs] $clock_port]

set_input_delay  -clock clk -max $input_delay_max  $data_inputs
set_output_delay -clock clk -max $output_delay_max [all_outputs]

# Hold at the ports
# The minimum delays count from the clock's arrival at a flop of the run,
# because the flops that drive and take these ports in the block sit on the
# same clock tree. Timed from the ideal edge, every input would need hold
# buffers worth the whole insertion delay. Before the tree is built the
# arrival is the ideal edge.
set launch_pin [lindex [get_pins -of_objects [all_registers -edge_triggered -cells] \
                          -filter "direction == input && name == CLK"] 0]

set_input_delay  -clock clk -min $input_delay_min  -reference_pin $launch_pin $data_inputs
set_output_delay -clock clk -min $output_delay_min -reference_pin $launch_pin [all_outputs]

# The reset net has no buffers before placement, so it is a false path up to
# global placement. The placement hook removes this exception.
set_false_path -from $reset_port
