#!/usr/bin/env bash
# Cells, area and worst endpoint inside each named instance of a unit netlist
# that syn/synth_unit.sh left with its hierarchy kept (HIER=1). STAGES lists
# instance paths, for example "u_ingress u_tagdir/u_pipe/u_sched".
set -euo pipefail
cd "$(dirname "$0")/.."

unit=${UNIT:?set UNIT to the module of the run}
dir=${BUILD_DIR:?set BUILD_DIR to the run folder of the unit}
stages=${STAGES:?set STAGES to the instance paths}
clock_ps=${CLOCK_PS:-2500}
io_delay_pct=${IO_DELAY_PCT:-30}
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
io_delay=$((clock_ps * io_delay_pct / 100))

# Standard cells first, because the first library read sets the units
libs=$(echo "$dir"/*.lib "$lib_dir"/fakeram7_*.lib "$lib_dir"/fakeregfile_*.lib)

cat >"$dir/stages_sta.tcl" <<TCL
foreach lib {$libs} { read_liberty \$lib }
read_verilog $dir/$unit.v
link_design $unit
create_clock -name clk -period $clock_ps [get_ports clk]
set inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay $io_delay -clock clk \$inputs
set_output_delay $io_delay -clock clk [all_outputs]
# The identity ports (bank_id, cluster_id, stop_id) are tied to constants
# by zl2_top, so no path starts there. A false path rather than
# set_case_analysis keeps every bank number timed, since one netlist is
# placed for all of them.
set identity [get_ports -quiet {bank_id* cluster_id* stop_id*}]
if {[llength \$identity]} {
  set_false_path -from \$identity
}


# Leaf cells below an instance, through every level of its hierarchy
proc leaf_cells {path} {
  set leaves [get_cells -quiet -filter "is_hierarchical==0" \$path/*]
  foreach child [get_cells -quiet -filter "is_hierarchical==1" \$path/*] {
    set leaves [concat \$leaves [leaf_cells [get_full_name \$child]]]
  }
  return \$leaves
}

foreach stage {$stages} {
  set cells [leaf_cells \$stage]
  set area 0.0
  foreach cell \$cells {
    set area [expr {\$area + [get_property [get_property \$cell liberty_cell] area]}]
  }
  puts [format "== %s cells %d area %.1f" \$stage [llength \$cells] \$area]
  set pins [get_pins -of_objects \$cells -filter "direction==input"]
  report_checks -path_delay max -to \$pins -digits 1
}
exit
TCL
sta -no_splash -exit "$dir/stages_sta.tcl" | grep -v '^Warning' >"$dir/stages.txt"

# One line per instance: cells, area, worst path and its depth
awk '/^== / {stage = $2; cells = $4; area = $6} /^Startpoint/ {start = $2} /^Endpoint/ {end = $2; depth = 0}
  end != "" && / [v^] [^ ]+\/[A-Za-z0-9_]+ \(/ && !/DFF|fakeram|fakeregfile/ {depth++}
  /slack/ && end != "" {print stage, "cells", cells, "area", area, start, "->", end, "depth", depth, "slack", $1; end = ""}
  /^No paths found/ {print stage, "cells", cells, "area", area, "no endpoint inside"}' \
  "$dir/stages.txt" | tee "$dir/stages_summary.txt"
