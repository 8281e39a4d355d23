# ASAP7 libraries count time in ps and capacitance in fF
set clk_period 2504.0
set input_max [expr {0.30 * $clk_period}]
set output_max [expr {0.30 * $clk_period}]

create_clock -name i_clk -period $clk_period [get_ports i_clk]

set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]

# port budgets
# A port is taken to meet a register of the neighbouring unit through at most 30% of the cycle
# of logic on that side. The minimum delays of zero allow a port wired straight to a register.
set_input_delay -clock i_clk -max $input_max $data_inputs
set_input_delay -clock i_clk -min 0.0 $data_inputs
set_output_delay -clock i_clk -max $output_max [all_outputs]
set_output_delay -clock i_clk -min 0.0 [all_outputs]

# port loading
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.898 [all_outputs]
