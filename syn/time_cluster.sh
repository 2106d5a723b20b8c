#!/usr/bin/env bash
# Time cluster stop 1 with its agent and two banks. The wrapper is
# synthesized around black boxes and linked to the unit netlists that
# syn/synth.sh left in BUILD_DIR (ring, agent, bank). Both banks use the one
# bank netlist and differ only in the constant on bank_id.
set -euo pipefail
cd "$(dirname "$0")/.."

out=${BUILD_DIR:-build/synth/full}
clock_ps=${CLOCK_PS:-2500}
io_delay_pct=${IO_DELAY_PCT:-30}
dir=$out/cluster
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM

UNIT=zl2_cluster_timing BLACKBOX="zl2_ring zl2_agent zl2_bank" BUILD_DIR=$dir \
  CLOCK_PS=$clock_ps bash syn/synth_unit.sh >"$dir.wrapper.log" 2>&1

libs=$(ls "$dir"/*.lib | tr '\n' ' ')
macro_libs=$(ls "$lib_dir"/fakeram7_*.lib "$lib_dir"/fakeregfile_*.lib | tr '\n' ' ')
io_delay=$((clock_ps * io_delay_pct / 100))

cat >"$dir/cluster_sta.tcl" <<TCL
foreach lib {$libs $macro_libs} { read_liberty \$lib }
foreach netlist {$out/ring/zl2_ring.v $out/agent/zl2_agent.v $out/bank/zl2_bank.v $dir/zl2_cluster_timing.v} {
  read_verilog \$netlist
}
link_design zl2_cluster_timing
create_clock -name clk -period $clock_ps [get_ports clk]
set inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay $io_delay -clock clk \$inputs
set_output_delay $io_delay -clock clk [all_outputs]
puts "== worst paths"
report_checks -path_delay max -group_path_count 3 -digits 1
puts "== through the injection ready of the stop"
report_checks -path_delay max -digits 1 -through [get_pins {u_ring/s_*_ready*}]
puts "== through the ejection valid of the stop"
report_checks -path_delay max -digits 1 -through [get_pins {u_ring/m_ctrl_valid* u_ring/m_data_valid*}]
puts "== from a register of the stop through an ejection valid"
report_checks -path_delay max -digits 1 -from [get_pins u_ring/*/CLK] \
  -through [get_pins {u_ring/m_ctrl_valid* u_ring/m_data_valid*}]
report_wns -digits 1
report_tns -digits 1
exit
TCL
sta -no_splash -exit "$dir/cluster_sta.tcl" | tee "$dir/timing.txt"

awk '/^== / {section = $0} /^Startpoint/ {start = $2} /^Endpoint/ {end = $2; depth = 0}
  end != "" && / [v^] [^ ]+\/[A-Za-z0-9_]+ \(/ && !/DFF|fakeram|fakeregfile/ {depth++}
  /slack/ && end != "" {print section ": " start, "->", end, "depth", depth, "slack", $1; end = ""}' \
  "$dir/timing.txt" | tee "$dir/depth.txt"
