# ASAP7 libraries count time in ps and capacitance in fF
set clk_period 2504.0
set input_max [expr {0.30 * $clk_period}]
set output_max [expr {0.30 * $clk_period}]

create_clock -name i_clk -period $clk_period [get_ports i_clk]

set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]

# port budgets
# A port is taken to meet a register of the neighbouring unit through at most 30% of the cycle
# of logic on that side. The minimum delays of zero allow a port wired straight to a register.
# The delays count from the clock at a flip-flop of this unit, which stands for the neighbouring
# register on a clock tree balanced with this one. Counted from the clock port instead, every
# input would have to be delayed by the whole tree latency to meet hold once the tree is built,
# which overflows the hold repair of mh_bus. Before the tree exists the reference is the ideal
# clock.
set reference_register [lindex [get_cells -hierarchical -filter "ref_name =~ DFF*"] 0]
set reference_pin [get_pins -of_objects $reference_register -filter "name == CLK"]
set_input_delay -clock i_clk -reference_pin $reference_pin -max $input_max $data_inputs
set_input_delay -clock i_clk -reference_pin $reference_pin -min 0.0 $data_inputs
set_output_delay -clock i_clk -reference_pin $reference_pin -max $output_max [all_outputs]
set_output_delay -clock i_clk -reference_pin $reference_pin -min 0.0 [all_outputs]

# port loading
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.898 [all_outputs]
