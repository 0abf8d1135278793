# Timing constraints for bmb_top, times in ps
current_design bmb_top

set clock_period 2500
set input_delay_max 500
set input_delay_min 50
set output_delay_max 500
set output_delay_min 0

create_clock -name core_clock -period $clock_period [get_ports i_clk]

# Port delays, the reset included
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_delay_max -clock core_clock $data_inputs
set_input_delay -min $input_delay_min -clock core_clock $data_inputs
set_output_delay -max $output_delay_max -clock core_clock [all_outputs]
set_output_delay -min $output_delay_min -clock core_clock [all_outputs]

# Port drive and load, in fF
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]
