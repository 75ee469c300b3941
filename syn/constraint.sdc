# Clock and port constraints for ipk_demod on ASAP7 (times in ps)

set clk_period 3000
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 100 [get_clocks clk]

# Apply separate minimum and maximum delays on every port
# Every port of a unit faces a register stage of the neighbouring unit, and
# the block ports face the channelizer, the output sink and the APB master in
# the same way. The maximum of a quarter period covers the neighbour's
# clock-to-output, the logic between its register and the port, and the wire.
# The minimum of 50 ps is the neighbour's fastest clock-to-output with no
# logic. Both are given against the ideal clock at the port, so after clock
# tree synthesis the hold repair also covers the unit's own insertion delay.
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set_input_delay -clock clk -max [expr $clk_period * 0.25] $data_inputs
set_input_delay -clock clk -min 50 $data_inputs
set_output_delay -clock clk -max [expr $clk_period * 0.25] [all_outputs]
set_output_delay -clock clk -min 50 [all_outputs]
