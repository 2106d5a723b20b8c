# Worst setup and hold slack at each corner, and routed signal nets, of a
# finished make pnr unit, into zl2_corners.rpt beside the flow's reports
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

set report $::env(REPORTS_DIR)/zl2_corners.rpt
file delete $report

foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set out [open $report a]
    puts $out "== $check $corner"
    close $out
    report_checks -path_delay $delay -scenes $corner -format slack_only >> $report
  }
}

# Signal nets with two or more pins, and those of them with routing
set nets 0
set routed 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] ne "NULL"} {
    incr routed
  }
}
set out [open $report a]
puts $out "== nets"
puts $out "signal nets $nets routed $routed"
close $out
