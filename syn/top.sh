#!/usr/bin/env bash
# Time a top level assembled from unit timing models
#
# Usage: syn/top.sh <top> <unit>[:NAME=VALUE,...] ...
# Every unit must have timing models from syn/synth.sh, run with the
# parameters that the top gives its instance (TOP_PARAMS). The top is
# synthesized with the units as black boxes, and OpenSTA times the glue
# netlist with the WC and BC model of every unit against syn/jv.sdc on the
# top's ports. Exit status 0 when timing is met, 2 when a slack is negative,
# 1 when the run could not produce its figures.

set -euo pipefail

top=${1:?usage: syn/top.sh <top> <unit>[:NAME=VALUE,...] ...}
shift
[ $# -gt 0 ] || { echo "top: $top: no units named"; exit 1; }
root=$(cd "$(dirname "$0")/.." && pwd)
flow_home=${FLOW_HOME:-/opt/orfs/flow}
name=${top}_assembled
build=$root/build/synth/$name
jobs=${SYNTH_JOBS:-3}

command -v sta > /dev/null || { echo "top: $top: sta not found"; exit 1; }

# Find the timing models of every unit, which syn/synth.sh writes beside its netlist
units=()
models=()
for spec in "$@"; do
  unit=${spec%%:*}
  folder=$unit
  if [ "$spec" != "$unit" ]; then
    params=$(echo "${spec#*:}" | tr ',' ' ')
    folder=${unit}_$(echo "$params" | tr -c 'A-Za-z0-9\n' '_')
  fi
  model=$root/build/synth/$folder/model
  [ -s "${model}_WC.lib" ] && [ -s "${model}_BC.lib" ] ||
    { echo "top: $top: no timing models of $spec, run syn/synth.sh $unit first"; exit 1; }
  echo "top: $top: unit $spec from ${model}_WC.lib and ${model}_BC.lib"
  units+=("$unit")
  models+=("$model")
done

# Synthesize the glue with the units as black boxes
rm -rf "$build"
mkdir -p "$build"
cd "$build"
start=$SECONDS
echo "top: $top: glue synthesis started $(date +%T), log $build/flow.log"
flow=(nice -n "${SYNTH_NICE:-10}" make --no-print-directory -f "$flow_home/Makefile"
  DESIGN_CONFIG="$root/syn/config.mk" TOP="$top" FLOW_HOME="$flow_home" NUM_CORES="$jobs"
  JV_NICKNAME="$name" JV_BLACKBOXES="${units[*]}")
rc=0
TMPDIR=/tmp /usr/bin/time -f %M -o glue_peak_kb.txt "${flow[@]}" synth > flow.log 2>&1 || rc=$?
if [ $rc -ne 0 ]; then
  echo "top: $top: glue synthesis FAILED after $((SECONDS - start)) s"
  grep -E "ERROR|Error|error:" flow.log | head -20 || tail -20 flow.log
  exit 1
fi
echo "top: $top: glue synthesis done in $((SECONDS - start)) s"
glue=$build/results/asap7/$name/base/1_2_yosys.v

# Refuse a glue netlist that defines a unit module, which would shadow the unit netlist
for unit in "${units[@]}"; do
  if grep -qE "^module $unit *\(" "$glue"; then
    echo "top: $top: glue netlist defines $unit"
    exit 1
  fi
done

# Time the assembled netlist at both corners
eval "$("${flow[@]}" print-WC_LIB_FILES print-BC_LIB_FILES |
  sed -nE 's/^(WC|BC)_LIB_FILES: *(.*)$/\1_libs="\2"/p')"
[ -n "${WC_libs:-}" ] && [ -n "${BC_libs:-}" ] || { echo "top: $top: corner libraries unknown"; exit 1; }
{
  echo "define_corners WC BC"
  echo "foreach lib {$WC_libs} { read_liberty -corner WC \$lib }"
  echo "foreach lib {$BC_libs} { read_liberty -corner BC \$lib }"
  for model in "${models[@]}"; do
    echo "read_liberty -corner WC ${model}_WC.lib"
    echo "read_liberty -corner BC ${model}_BC.lib"
  done
  echo "read_verilog $glue"
  echo "link_design $top"
  echo "read_sdc $root/syn/jv.sdc"
  echo "source $root/syn/report.tcl"
} > sta.tcl
echo "top: $top: static timing of the assembled netlist at WC and BC"
rc=0
/usr/bin/time -f %M -o sta_peak_kb.txt sta -no_init -no_splash -exit sta.tcl > sta.log 2>&1 || rc=$?
if [ $rc -ne 0 ] || grep -qE "^Error" sta.log; then
  echo "top: $top: static timing FAILED, log $build/sta.log"
  grep -E "^(Error|Warning: .*not found)" sta.log | head -10 || tail -20 sta.log
  exit 1
fi
if grep -qiE "unconstrained endpoint|combinational loop|black box|blackbox" sta.log; then
  echo "top: $top: incomplete netlist or constraints, see $build/sta.log"
  exit 1
fi

# Summarize
figure() { sed -nE "s/^jv_$1 (.*)$/\1/p" sta.log | head -1; }
setup=$(figure setup_slack)
hold=$(figure hold_slack)
for value in "$(figure cells)" "$(figure flops)" "$setup" "$hold"; do
  [[ "$value" =~ ^-?[0-9]+(\.[0-9]+)?$ ]] || { echo "top: $top: figure missing in $build/sta.log"; exit 1; }
done
{
  echo "top $top"
  echo "units ${*}"
  echo "cells $(figure cells)"
  echo "flops $(figure flops)"
  echo "macros $(figure macros)"
  echo "wc_setup_slack_ps $setup"
  echo "wc_setup_start $(figure setup_start)"
  echo "wc_setup_end $(figure setup_end)"
  echo "bc_hold_slack_ps $hold"
  echo "bc_hold_start $(figure hold_start)"
  echo "bc_hold_end $(figure hold_end)"
  echo "total_seconds $((SECONDS - start))"
} > summary.txt
sed "s/^/top: $top: /" summary.txt

if awk -v s="$setup" -v h="$hold" 'BEGIN { exit !(s < 0 || h < 0) }'; then
  echo "top: $top: timing NOT met"
  exit 2
fi
echo "top: $top: timing met"
