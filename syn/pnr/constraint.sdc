# times in picoseconds, the unit of the asap7 cell libraries
set clock_period 1667
set input_delay_max 400
set input_delay_min 50
set output_delay_max 400
set output_delay_min -30
set port_load 2.0

create_clock -name clk -period $clock_period [get_ports clk]

# A unit's rst_n is the output of the top-level reset synchronizer, so it is
# timed like any other input.
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set data_outputs [all_outputs]

set_input_delay -max $input_delay_max -clock clk $data_inputs
set_input_delay -min $input_delay_min -clock clk $data_inputs
set_output_delay -max $output_delay_max -clock clk $data_outputs
set_output_delay -min $output_delay_min -clock clk $data_outputs

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load $port_load $data_outputs
