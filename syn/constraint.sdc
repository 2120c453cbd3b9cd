current_design $::env(DESIGN_NAME)

# times in ps
set clk_period 2780
create_clock -name i_clk -period $clk_period [get_ports i_clk]

# io budgets
set input_max [expr {0.25 * $clk_period}]
set input_min 30
set output_max [expr {0.25 * $clk_period}]
# a receiving register may need 10 ps more hold than its wire gives
set output_min -10

# i_rst_n is a synchronous reset, so it is timed with the other inputs
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]

set_input_delay -clock i_clk -max $input_max $inputs
set_input_delay -clock i_clk -min $input_min $inputs
set_output_delay -clock i_clk -max $output_max $outputs
set_output_delay -clock i_clk -min $output_min $outputs
