# Worst slack of a routed make pnr unit under the present constraint.sdc
source $::env(SCRIPTS_DIR)/load.tcl
source $::env(SCRIPTS_DIR)/read_liberty.tcl
read_db $::env(RESULTS_DIR)/6_final.odb

# The flow's 6_final.sdc holds the link rows of its own run, so a unit laid
# out before a row changed is timed with the present file instead
read_sdc $::env(SDC_FILE)
source $::env(PLATFORM_DIR)/setRC.tcl
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

set report $::env(REPORTS_DIR)/zl2_retime.rpt
file delete $report

foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set out [open $report a]
    puts $out "== $check $corner"
    close $out
    report_checks -path_delay $delay -scenes $corner -format slack_only >> $report
  }
}

set out [open $report a]
puts $out "== worst setup endpoints WC"
close $out
report_checks -path_delay max -scenes WC -group_path_count 20 -format end >> $report
