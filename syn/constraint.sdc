# Unit constraints, one 320 MHz clock

current_design $::env(DESIGN_NAME)

set clk_period 3125
set io_delay [expr {$clk_period * 0.2}]

# Earliest change of a port after the clock
# This is the smallest clock-to-output delay of the ASAP7 flip-flops at the fast corner (DFFHQNx1 at the
# smallest slew and load of its FF table) with no wire, the same as in the boundary constraints.
set hold_delay 32

create_clock -name clk -period $clk_period [get_ports clk]

# Delay every port against the clock
set_input_delay -max $io_delay -clock clk [all_inputs -no_clocks]
set_output_delay -max $io_delay -clock clk [all_outputs]

# Hold every port against the earliest change of a neighbouring flip-flop
set_input_delay -min $hold_delay -clock clk [all_inputs -no_clocks]
set_output_delay -min [expr {-$hold_delay}] -clock clk [all_outputs]
