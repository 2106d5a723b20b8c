#!/usr/bin/env bash
# Synthesize one module at the full-build parameters on ASAP7 RVT and time it
# at the slow corner. Set UNIT, and optionally PARAMS (NAME=VALUE
# settings), CLOCK_PS, IO_DELAY_PCT and BUILD_DIR. BLACKBOX names modules
# kept as empty instances, and HIER=1 keeps the unit's own hierarchy.
set -euo pipefail
shopt -s nullglob
cd "$(dirname "$0")/.."

unit=${UNIT:?set UNIT to a module name}
clock_ps=${CLOCK_PS:-2500}
io_delay_pct=${IO_DELAY_PCT:-30}
out=${BUILD_DIR:-build/synth/$unit}
lib_dir=${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow}/platforms/asap7/lib/NLDM
export TMPDIR=/tmp
mkdir -p "$out"

# Slow-corner libraries, unpacked because abc reads plain text only
libs=()
for name in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
  SIMPLE_RVT_SS_nldm_211120 SEQ_RVT_SS_nldm_220123; do
  source_lib=$lib_dir/asap7sc7p5t_$name.lib
  if [ -f "$source_lib.gz" ]; then
    zcat "$source_lib.gz" >"$out/$name.lib"
  else
    cp "$source_lib" "$out/$name.lib"
  fi
  libs+=("$out/$name.lib")
done
liberty_args=$(printf -- '-liberty %s ' "${libs[@]}")
dont_use='-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*'

# RAM macros, black boxes to Yosys and timed from their own Liberty files
macro_libs=("$lib_dir"/fakeram7_*.lib "$lib_dir"/fakeregfile_*.lib)
macro_read=$(printf -- 'read_liberty -lib %s; ' "${macro_libs[@]}")
macro_stat=$(printf -- '-liberty %s ' "${macro_libs[@]}")

# Sources: the whole list, of which slang elaborates the unit's tree only
unit_file=$(grep -lsE "^module $unit\b" rtl/*/*.v syn/*.v | head -n 1)
file_args="-f rtl/zl2.f"
case $unit_file in syn/*) file_args+=" $unit_file" ;; esac
hier_args=""
for module in ${BLACKBOX:-}; do
  hier_args+=" --blackboxed-module $module"
done
flatten=-flatten
if [ "${HIER:-0}" = 1 ]; then
  hier_args+=" --keep-hierarchy"
  flatten=""
fi

# Full-build values for the parameters this module declares, then PARAMS.
# A PARAMS setting replaces the full-build value of its name, because
# read_slang keeps the first -G of a name.
declare -A values=([NUM_BANKS]=16 [BANK_BYTES]=2097152 [RING_DATA_W]=512 [REMAP_ENTRIES]=1024)
names=(NUM_BANKS BANK_BYTES RING_DATA_W REMAP_ENTRIES)
for setting in ${PARAMS:-}; do
  [ -n "${values[${setting%%=*}]+set}" ] || names+=("${setting%%=*}")
  values[${setting%%=*}]=${setting#*=}
done
params=""
header=$(sed -n "/^module $unit\b/,/);/p" "$unit_file")
for name in "${names[@]}"; do
  if grep -q "parameter $name\b" <<<"$header"; then
    params+=" -G $name=${values[$name]}"
  fi
done

# Driver and load that abc sizes and buffers against, as in the platform flow
cat >"$out/abc.constr" <<CONSTR
set_driving_cell BUFx2_ASAP7_75t_R
set_load 3.898
CONSTR

# read_slang defines SYNTHESIS, which selects the macro path of the RAM wrappers
yosys -q -l "$out/yosys.log" -p "
  $macro_read
  read_slang -Irtl/include $file_args --top $unit $params $hier_args
  synth $flatten -top $unit
  dfflibmap $liberty_args $dont_use
  abc -D $clock_ps -constr $out/abc.constr $liberty_args $dont_use
  opt_clean -purge
  tee -o $out/cells.txt stat -top $unit $liberty_args $macro_stat
  write_verilog -noattr -noexpr $out/$unit.v
"

# Black boxes keep their parameters in the netlist, which OpenSTA cannot read
perl -0pi -e 's/^(\s*[\w\\\$.]+) #\(.*?^\s*\) /$1 /gms' "$out/$unit.v"

# Ports other than the clocks and resets get IO_DELAY_PCT of the period
# outside the unit. The resets are left untimed because they are not buffered
# until placement.
# INPUT_DELAYS gives some inputs their own delay in ps, as in "rd_valid=1800
# rd_way*=1700", for a port that another unit drives late.
io_delay=$((clock_ps * io_delay_pct / 100))
input_delays=""
read -r -a delay_settings <<<"${INPUT_DELAYS:-}"
for setting in "${delay_settings[@]}"; do
  input_delays+="set_input_delay ${setting#*=} -clock clk [get_ports {${setting%%=*}}]"$'\n'
done
cat >"$out/sta.tcl" <<TCL
foreach lib {${libs[*]} ${macro_libs[*]}} { read_liberty \$lib }
read_verilog $out/$unit.v
link_design $unit
set inputs [all_inputs]
set outputs [all_outputs]
if {[llength [get_ports -quiet clk]]} {
  create_clock -name clk -period $clock_ps [get_ports clk]
  set inputs [delete_from_list \$inputs [get_ports clk]]
} else {
  create_clock -name clk -period $clock_ps
}
set inputs [delete_from_list \$inputs [get_ports -quiet rst_n]]

# The register block's APB port runs on pclk, at the core clock's period as
# in make pnr. The request payload and the answer data cross between the
# clocks beside the synchronized handshake levels, so every path between
# the two is bounded to one period without clock latency, as in make pnr
# (syn/pnr/constraint.sdc), and hold is not checked across.
if {[llength [get_ports -quiet pclk]]} {
  create_clock -name pclk -period $clock_ps [get_ports pclk]
  set inputs [delete_from_list \$inputs [get_ports {pclk presetn}]]
  set apb_inputs [get_ports -quiet s_apb_* -filter "direction == input"]
  set apb_outputs [get_ports -quiet s_apb_* -filter "direction == output"]
  set inputs [delete_from_list \$inputs \$apb_inputs]
  set outputs [delete_from_list \$outputs \$apb_outputs]
  set_input_delay $io_delay -clock pclk \$apb_inputs
  set_output_delay $io_delay -clock pclk \$apb_outputs
  foreach {launch capture} {pclk clk clk pclk} {
    set_max_delay -ignore_clock_latency -from [get_clocks \$launch] -to [get_clocks \$capture] $clock_ps
    set_false_path -hold -from [get_clocks \$launch] -to [get_clocks \$capture]
  }
}
set_input_delay $io_delay -clock clk \$inputs
set_output_delay $io_delay -clock clk \$outputs
$input_delays# The identity ports (bank_id, cluster_id, stop_id) are tied to constants
# by zl2_top, so no path starts there. A false path rather than
# set_case_analysis keeps every bank number timed, since one netlist is
# placed for all of them.
set identity [get_ports -quiet {bank_id* cluster_id* stop_id*}]
if {[llength \$identity]} {
  set_false_path -from \$identity
}

report_checks -path_delay max -group_path_count 3 -digits 1
if {[llength [get_clocks -quiet pclk]]} {
  puts "Crossing paths, pclk to clk and clk to pclk"
  report_checks -path_delay max -from [get_clocks pclk] -to [get_clocks clk] -digits 1
  report_checks -path_delay max -from [get_clocks clk] -to [get_clocks pclk] -digits 1
}
report_wns -digits 1
report_tns -digits 1
exit
TCL
sta -no_splash -exit "$out/sta.tcl" | tee "$out/timing.txt"

# Logic depth of each reported path, in cells including buffers
awk '/^Startpoint/ {start = $2} /^Endpoint/ {end = $2; depth = 0}
  end != "" && / [v^] [^ ]+\/[A-Za-z0-9_]+ \(/ && !/DFF|fakeram|fakeregfile/ {depth++}
  /data arrival time/ && end != "" {print start, "->", end, "depth", depth; end = ""}' \
  "$out/timing.txt" | tee "$out/depth.txt"

grep -E '^ +[0-9]+ +[0-9.]+ +cells$|Chip area' "$out/cells.txt" || true
