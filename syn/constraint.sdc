current_design $::env(DESIGN_NAME)

# times in ps
set clk_period 2777.8
create_clock -name i_clk -period $clk_period [get_ports i_clk]

# 50 ps for skew between separately laid-out units' clock trees, setup adds 50 ps of jitter
set_clock_uncertainty -setup 100 [get_clocks i_clk]
set_clock_uncertainty -hold 50 [get_clocks i_clk]

# io budgets
set input_max [expr {0.25 * $clk_period}]
set input_min 30
set output_max [expr {0.25 * $clk_period}]
# a unit holds its outputs as long as its receivers assume, so the two hold checks add up
set output_min [expr {-$input_min}]

# i_rst_n is a synchronous reset, so it is timed with the other inputs
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]

set_input_delay -clock i_clk -max $input_max $inputs
set_input_delay -clock i_clk -min $input_min $inputs
set_output_delay -clock i_clk -max $output_max $outputs
set_output_delay -clock i_clk -min $output_min $outputs
