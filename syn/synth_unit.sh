#!/usr/bin/env bash
# Synthesize one module at the full-build parameters on ASAP7 RVT and time it
# at the slow corner. Set UNIT, and optionally CLOCK_PS and BUILD_DIR.
set -euo pipefail
cd "$(dirname "$0")/.."

unit=${UNIT:?set UNIT to a module name}
clock_ps=${CLOCK_PS:-2500}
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

# Full-build values for the parameters this module declares
params=""
header=$(sed -n "/^module $unit\b/,/);/p" $(grep -vE '^\s*(//|\+|$)' rtl/zl2.f))
for setting in NUM_BANKS=16 BANK_BYTES=2097152 RING_DATA_W=512 REMAP_ENTRIES=1024; do
  if grep -q "parameter ${setting%%=*}\b" <<<"$header"; then
    params+=" -G $setting"
  fi
done

yosys -q -l "$out/yosys.log" -p "
  read_slang -Irtl/include --allow-use-before-declare -f rtl/zl2.f --top $unit $params
  synth -flatten -top $unit
  dfflibmap $liberty_args $dont_use
  abc -D $clock_ps $liberty_args $dont_use
  opt_clean -purge
  tee -o $out/cells.txt stat $liberty_args
  write_verilog -noattr -noexpr $out/$unit.v
"

cat >"$out/sta.tcl" <<TCL
foreach lib {${libs[*]}} { read_liberty \$lib }
read_verilog $out/$unit.v
link_design $unit
if {[llength [get_ports -quiet clk]]} {
  create_clock -name clk -period $clock_ps [get_ports clk]
  set inputs [delete_from_list [all_inputs] [get_ports clk]]
} else {
  create_clock -name clk -period $clock_ps
  set inputs [all_inputs]
}
set_input_delay 0 -clock clk \$inputs
set_output_delay 0 -clock clk [all_outputs]
report_checks -path_delay max -group_path_count 3 -digits 1
report_wns -digits 1
report_tns -digits 1
exit
TCL
sta -no_splash -exit "$out/sta.tcl" | tee "$out/timing.txt"

grep -E '^ +[0-9]+ +[0-9.]+ +cells$|Chip area' "$out/cells.txt"
