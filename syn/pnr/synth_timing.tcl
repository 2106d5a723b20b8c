# Worst setup paths of a make pnr unit before placement, on the netlist of
# the flow's synthesis, into zl2_synth_timing.rpt beside the flow's reports
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set report $::env(REPORTS_DIR)/zl2_synth_timing.rpt
file delete $report
report_checks -path_delay max -scenes WC -fields {fanout} -digits 1 > $report
report_checks -path_delay max -scenes WC -group_path_count 20 -format end >> $report

# Last line, read by make pnr-timing
report_worst_slack -max -digits 1 >> $report
