current_design $::env(DESIGN_NAME)

set clk_period 3000
set io_max [expr {$clk_period * 0.2}]
set io_min 50

create_clock -name core_clock -period $clk_period [get_ports i_clk]

set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set_input_delay -max $io_max -clock core_clock $data_inputs
set_input_delay -min $io_min -clock core_clock $data_inputs
set_output_delay -max $io_max -clock core_clock [all_outputs]
set_output_delay -min $io_min -clock core_clock [all_outputs]
