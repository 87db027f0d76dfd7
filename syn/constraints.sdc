set clock_period 2500
set input_max 500
set input_min 50
set output_max 500
set output_min 0

# a combinational submodule laid out alone has no clk port, so its port
# delays refer to a virtual clock of the same period
if { [llength [get_ports -quiet clk]] > 0 } {
  create_clock -name clk -period $clock_period [get_ports clk]
} else {
  create_clock -name clk -period $clock_period
}

set inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max $input_max $inputs
set_input_delay -clock clk -min $input_min $inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]
