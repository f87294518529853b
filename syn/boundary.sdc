# Unit boundary constraints, half the period on each port

current_design $::env(DESIGN_NAME)

set clk_period 3125
set io_delay [expr {$clk_period * 0.5}]

create_clock -name clk -period $clk_period [get_ports clk]

# Split the period between the driving and the receiving unit
set_input_delay $io_delay -clock clk [all_inputs -no_clocks]
set_output_delay $io_delay -clock clk [all_outputs]
