#!/usr/bin/env bash
# Equivalence of a module with its version at an earlier commit, after a split
# Usage: [PARAMS="NAME=VALUE ..."] [JOBS=2] syn/eqy_split.sh COMMIT TOP [INSTANCE | !NET ...]
set -euo pipefail
cd "$(dirname "$0")/.."

commit=${1:?commit}
top=${2:?top module}
shift 2
out=${BUILD_DIR:-build/eqy/$top}
rm -rf "$out"
mkdir -p "$out/gold"
git archive "$commit" rtl | tar -x -C "$out/gold"

# Files of TOP and of every module below it, in the order of rtl/zl2.f
tree_files() {
  local tree=$1 listed wanted=" $top " found=1 file module
  listed=$(sed -e 's,//.*,,' -e '/^+/d' -e '/^\s*$/d' "$tree/rtl/zl2.f")
  while [ $found = 1 ]; do
    found=0
    for file in $listed; do
      module=$(basename "$file" .v)
      grep -q " $module " <<<"$wanted" || continue
      for module in $(grep -oE '^\s*zl2_\w+ ' "$tree/$file" | tr -d ' '); do
        if ! grep -q " $module " <<<"$wanted"; then
          wanted+="$module "
          found=1
        fi
      done
    done
  done
  for file in $listed; do
    if grep -q " $(basename "$file" .v) " <<<"$wanted"; then echo "$tree/$file"; fi
  done
}

design() {
  local tree=$1 files
  files=$(tree_files "$tree")
  local chparam=""
  for setting in ${PARAMS:-}; do
    chparam+=" -set ${setting%%=*} ${setting#*=}"
  done
  echo "read_verilog -sv -nosynthesis -I $tree/rtl/include" $files
  if [ -n "$chparam" ]; then echo "chparam$chparam $top"; fi
  echo "prep -top $top"
  # A parameterized top is named \$paramod..., which eqy does not match
  echo "rename -top $top"
  echo flatten
  echo memory_map
  echo opt_clean
}

{
  echo "[gold]"
  design "$(realpath "$out/gold")"
  echo
  echo "[gate]"
  design "$(pwd)"
  echo
  echo "[match *]"
  # A submodule's port is another name of a parent net, and eqy would take
  # the two names as separate partition inputs, so inside an instance only
  # registers and memory words are matched
  state='\w*_reg(\[[0-9]+\])*$|\w+(\[[0-9]+\])+$'
  echo "gold-nomatch /.*\\.(?!$state)[^.]*/"
  echo "gate-nomatch /.*\\.(?!$state)[^.]*/"
  # A net marked ! (another name of a port, say) is left unmatched, so only
  # its consumers are compared
  for net in "$@"; do
    case $net in "!"*)
      echo "gold-nomatch ${net#!}"
      echo "gate-nomatch ${net#!}"
      ;;
    esac
  done
  # A register or memory word that moved into a named instance (a path such
  # as u_source.u_changes) is matched to the gold one of its name a level up
  for instance in "$@"; do
    case $instance in "!"*) continue ;; esac
    parent=""
    case $instance in *.*) parent="${instance%.*}\\." ;; esac
    leaf=${instance##*.}
    echo "gate-match /($parent)$leaf\\.([A-Za-z0-9_.\\[\\]]+)/ \\1\\2"
  done
  echo
  # Data buses share one partition, rather than one per bit
  echo "[collect *]"
  echo "group *data*"
  echo "join *"
  echo
  echo "[strategy sat]"
  echo "use sat"
  echo "depth 4"
  echo "timeout 120"
  echo
  echo "[strategy bitwuzla]"
  echo "use sby"
  echo "engine smtbmc bitwuzla"
  echo "depth 4"
} >"$out/$top.eqy"

eqy -f -j "${JOBS:-2}" -d "$out/work" "$out/$top.eqy"
