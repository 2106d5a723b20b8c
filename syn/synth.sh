#!/usr/bin/env bash
# Synthesize and time every unique module of the full build with
# syn/synth_unit.sh, then the cluster stop with its real endpoints, and
# collect the results in build/synth/full/summary.txt. SYNTH_UNITS names
# the units to run again (for example "ring agent"), keeping the others.
set -uo pipefail
cd "$(dirname "$0")/.."

out=${BUILD_DIR:-build/synth/full}
jobs=${SYNTH_JOBS:-2}
unit_timeout=${UNIT_TIMEOUT:-5400}
mkdir -p "$out"

# Name, module, parameters, black boxes, keep hierarchy. The top keeps the
# units as black boxes, and each unit is measured on its own. The bank goes
# first because it takes longest.
units="bank|zl2_bank|||1
agent|zl2_agent|||1
ring|zl2_ring|||0
mem|zl2_mem|BRIDGE_ID=0||1
csr|zl2_csr|||0
top|zl2_top||zl2_ring zl2_agent zl2_bank zl2_mem zl2_csr|0"

run_unit() {
  IFS='|' read -r name module params blackbox hier <<<"$1"
  local dir=$out/$name
  if [ -n "$only" ] && ! grep -qw "$name" <<<"$only"; then
    return
  fi
  rm -rf "$dir"
  mkdir -p "$dir"
  local start=$SECONDS
  UNIT=$module PARAMS=$params BLACKBOX=$blackbox HIER=$hier BUILD_DIR=$dir \
    timeout "$unit_timeout" bash syn/synth_unit.sh >"$dir/run.log" 2>&1
  echo "$? $((SECONDS - start))" >"$dir/status"
}
export -f run_unit
only=${SYNTH_UNITS:-}
export out unit_timeout only

printf '%s\n' "$units" | xargs -d '\n' -P "$jobs" -I{} bash -c 'run_unit "$1"' _ {}

# Cluster stop, agent and two banks linked from the netlists above
unit_ok() { [ "$(cut -d' ' -f1 "$out/$1/status" 2>/dev/null)" = 0 ]; }
if unit_ok ring && unit_ok agent && unit_ok bank; then
  CLOCK_PS=${CLOCK_PS:-2500} BUILD_DIR=$out bash syn/time_cluster.sh >"$out/cluster.log" 2>&1
  echo "$? 0" >"$out/cluster.status"
else
  echo "skipped 0" >"$out/cluster.status"
fi

# Bank stages, each with the worst endpoint inside it
bank_stages="u_ingress u_tagdir/u_pipe/u_sched u_tagdir/u_pipe/u_victim u_tagdir/u_pipe/u_decide
u_tagdir/u_pipe/u_engine u_tagdir/u_pipe u_tagdir/u_pipe/u_readout u_tagdir/u_egress u_tagdir/u_array
u_tagdir/u_tracker u_tagdir/u_evict u_tagdir/u_fill u_tagdir/u_landing u_data u_mshr u_remap
u_mig_xfer u_mig u_heat u_place"
if unit_ok bank && grep -qw bank <<<"${only:-bank}"; then
  UNIT=zl2_bank BUILD_DIR=$out/bank STAGES=$bank_stages CLOCK_PS=${CLOCK_PS:-2500} \
    bash syn/time_stages.sh >"$out/bank/stages.log" 2>&1
fi

# Summary: cells, area and macros from the top of each hierarchy, slack and
# the worst endpoints from OpenSTA
{
  printf '%-8s %-7s %9s %11s %9s %12s  %s\n' unit status cells area wns_ps tns_ps macros
  for line in $(printf '%s\n' "$units" | cut -d'|' -f1); do
    dir=$out/$line
    if [ ! -s "$dir/status" ]; then
      printf '%-8s %-7s\n' "$line" "not run"
      continue
    fi
    read -r code seconds <"$dir/status"
    if [ "$code" != 0 ]; then
      printf '%-8s %-7s after %s s (exit %s, 124 is the time limit)\n' "$line" failed "$seconds" "$code"
      continue
    fi
    cells=$(awk '/^=== design hierarchy ===/ {h = 1} /cells$/ {c = $1} END {print c}' "$dir/cells.txt")
    area=$(awk '/Chip area/ {a = $NF} END {print a}' "$dir/cells.txt")
    macros=$(awk '/^=== design hierarchy ===/ {exit} $NF ~ /^fake(ram7|regfile)_[0-9x]+$/ {n[$NF] += $1}
      END {for (m in n) {printf "%s%d %s", sep, n[m], m; sep = ", "}}' "$dir/cells.txt")
    wns=$(awk '/^wns/ {print $3}' "$dir/timing.txt")
    tns=$(awk '/^tns/ {print $3}' "$dir/timing.txt")
    printf '%-8s %-7s %9s %11s %9s %12s  %s (%s s)\n' "$line" ok "$cells" "$area" "$wns" "$tns" "${macros:-none}" "$seconds"
  done
  echo
  for line in $(printf '%s\n' "$units" | cut -d'|' -f1); do
    [ -s "$out/$line/depth.txt" ] && sed "s/^/$line: /" "$out/$line/depth.txt"
  done
  echo
  [ -s "$out/bank/stages_summary.txt" ] && sed 's/^/bank stage: /' "$out/bank/stages_summary.txt" && echo
  echo "cluster timing: $(cat "$out/cluster.status")"
  [ -s "$out/cluster/depth.txt" ] && sed 's/^/cluster: /' "$out/cluster/depth.txt"
  [ -s "$out/cluster/timing.txt" ] && grep -E '^(wns|tns)' "$out/cluster/timing.txt" | sed 's/^/cluster: /'
} >"$out/summary.txt"
cat "$out/summary.txt"
