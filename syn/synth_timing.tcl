# worst setup slack of the synthesized netlist, without the flow's power and
# design rule reports, which take longer than synthesis on the large units
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_2_yosys.v 1_synth.sdc

set report $::env(REPORTS_DIR)/1_Post_synthesis.rpt
report_worst_slack -max -digits 2 > $report
report_tns -digits 2 >> $report
report_checks -path_delay max -fields {slew cap fanout} -digits 2 >> $report
