# ============================================================================
# rp_tm.sdc : clock and port timing of every block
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
set clock_port [get_ports clk]
set data_inputs [lsearch -inline -all -not -exact [all_inputs] $clock_port]

set_input_delay  -clock clk -max $input_delay_max  $data_inputs
set_input_delay  -clock clk -min $input_delay_min  $data_inputs
set_output_delay -clock clk -max $output_delay_max [all_outputs]
set_output_delay -clock clk -min $output_delay_min [all_outputs]

# The reset input is timed like the data inputs. It is expected from the
# integrator's reset synchronizer flop, so it gets the same input budget, and
# synthesis buffers its fan-out.
