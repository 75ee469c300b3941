# Clock and port constraints for ipk_demod on ASAP7 (times in ps)

set clk_period 3000
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 100 [get_clocks clk]

# Apply separate minimum and maximum delays on every port
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set_input_delay -clock clk -max [expr $clk_period * 0.25] $data_inputs
set_input_delay -clock clk -min 50 $data_inputs
set_output_delay -clock clk -max [expr $clk_period * 0.25] [all_outputs]
set_output_delay -clock clk -min 50 [all_outputs]
