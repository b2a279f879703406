current_design $::env(DESIGN_NAME)

set clk_period 3000
set io_max [expr {$clk_period * 0.2}]
set io_min 50

create_clock -name core_clock -period $clk_period [get_ports i_clk]

# The neighbours of a unit are clocked by the same balanced tree, so port
# delays are referred to a virtual clock that arrives as late as the unit's
# own flops do. Its latency is the clock insertion delay of the unit's layout,
# set per unit in syn/<unit>/config.mk with the run that measured it, and
# zero for synthesis, where the clock is ideal.
set io_latency 0
if { [info exists ::env(GEC_CLOCK_INSERTION)] } {
  set io_latency $::env(GEC_CLOCK_INSERTION)
}
create_clock -name io_clock -period $clk_period
set_clock_latency -source $io_latency [get_clocks io_clock]

set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set_input_delay -max $io_max -clock io_clock $data_inputs
set_input_delay -min $io_min -clock io_clock $data_inputs
set_output_delay -max $io_max -clock io_clock [all_outputs]
set_output_delay -min $io_min -clock io_clock [all_outputs]
