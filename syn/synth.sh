#!/usr/bin/env bash
# Synthesize and time one unit
#
# Usage: syn/synth.sh <top> [--time-only]
# With --time-only the netlist of the last run is timed again. HIER=1 in the
# environment maps the unit module by module instead of as one flat module,
# TOP_PARAMS="NAME=VALUE ..." sets parameters of the top module and runs in a
# build folder of its own, SYNTH_LIMIT=<seconds> stops a run that takes
# longer, and SYNTH_NICE sets the niceness of the flow (10 by default).
# Exit status 0 when timing is met, 2 when a slack is negative, 1 when the
# run could not produce its figures.

set -euo pipefail

top=${1:?usage: syn/synth.sh <top> [--time-only]}
time_only=${2:-}
root=$(cd "$(dirname "$0")/.." && pwd)
flow_home=${FLOW_HOME:-/opt/orfs/flow}
params=${TOP_PARAMS:-}
name=$top
if [ -n "$params" ]; then
  name=${top}_$(echo "$params" | tr -c 'A-Za-z0-9\n' '_')
fi
build=$root/build/synth/$name
jobs=${SYNTH_JOBS:-3}
hier=${HIER:-0}
if [ "$hier" = 1 ]; then mode=hierarchical; else mode=flat; fi

[ -f "$root/rtl/$top.f" ] || { echo "synth: $top: rtl/$top.f not found"; exit 1; }
command -v sta > /dev/null || { echo "synth: $top: sta not found"; exit 1; }
[ -f "$flow_home/Makefile" ] || { echo "synth: $top: no flow in $flow_home"; exit 1; }

flow_command=(nice -n "${SYNTH_NICE:-10}" make --no-print-directory -f "$flow_home/Makefile"
  DESIGN_CONFIG="$root/syn/config.mk" TOP="$top" FLOW_HOME="$flow_home"
  NUM_CORES="$jobs" JV_HIER="$hier" JV_NICKNAME="$name" JV_TOP_PARAMS="$(echo "$params" | tr '=' ' ')")
flow() {
  "${flow_command[@]}" "$@"
}

# List every process below the one given
descendants() {
  local child
  for child in $(pgrep -P "$1" || true); do
    echo "$child"
    descendants "$child"
  done
}

# Write the largest peak resident memory in KB of any process below this script every 5 s. GNU time misses a
# process that the time limit ends, because its parent dies first and never waits for it.
sample_peak() {
  local peak=0 pid kilobytes
  while true; do
    for pid in $(descendants $$ || true); do
      kilobytes=$(awk '/^VmHWM:/ { print $2 }' "/proc/$pid/status" 2> /dev/null || true)
      if [ -n "$kilobytes" ] && [ "$kilobytes" -gt "$peak" ]; then peak=$kilobytes; fi
    done
    echo "$peak" > "$1"
    sleep 5
  done
}

# Run a command under the run's time limit, if one is set, and write its peak resident memory in KB to the
# file named, and the sampled peak beside it
limit=${SYNTH_LIMIT:-0}
measured() {
  local seconds=$1
  local peak_file=$2
  shift 2
  local rc=0
  sample_peak "${peak_file%.txt}_sampled.txt" &
  sampler=$!
  trap 'kill "$sampler" 2> /dev/null || true' EXIT
  if [ "$seconds" -gt 0 ]; then
    /usr/bin/time -f %M -o "$peak_file" timeout "$seconds" "$@" || rc=$?
  else
    /usr/bin/time -f %M -o "$peak_file" "$@" || rc=$?
  fi
  kill "$sampler" 2> /dev/null || true
  wait "$sampler" 2> /dev/null || true
  trap - EXIT
  return $rc
}

# Read the larger of the measured and the sampled peak resident memory of a timed command in MB
peak_mb() {
  local kilobytes
  kilobytes=$(cat "$1" "${1%.txt}_sampled.txt" 2> /dev/null | grep -E '^[0-9]+$' | sort -n | tail -1 || true)
  if [ -n "$kilobytes" ]; then echo $(((kilobytes + 1023) / 1024)); else echo unknown; fi
}

start=$SECONDS
if [ "$time_only" = "--time-only" ]; then
  cd "$build"
  synth_seconds=$(cat synth_seconds.txt 2>/dev/null || echo unknown)
  synth_peak_mb=$(cat synth_peak_mb.txt 2>/dev/null || echo unknown)
  mode=$(cat flow_mode.txt 2>/dev/null || echo unknown)
else
  # Start from a clean build folder
  rm -rf "$build"
  mkdir -p "$build"
  cd "$build"
  echo "$mode" > flow_mode.txt

  # Run the flow's synthesis
  echo "synth: $top: $mode flow synthesis started $(date +%T), log $build/flow.log"
  rc=0
  TMPDIR=/tmp measured "$limit" synth_peak_kb.txt "${flow_command[@]}" synth > flow.log 2>&1 || rc=$?
  synth_peak_mb=$(peak_mb synth_peak_kb.txt)
  echo "$synth_peak_mb" > synth_peak_mb.txt
  if [ $rc -eq 124 ]; then
    echo "synth: $top: flow synthesis STOPPED at the limit of $limit s, peak memory $synth_peak_mb MB"
    echo "stopped $((SECONDS - start)) $synth_peak_mb" > stopped.txt
    exit 1
  elif [ $rc -ne 0 ]; then
    echo "synth: $top: flow synthesis FAILED after $((SECONDS - start)) s, peak memory $synth_peak_mb MB"
    grep -E "ERROR|Error|error:" flow.log | head -20 || tail -20 flow.log
    exit 1
  fi
  synth_seconds=$((SECONDS - start))
  echo "$synth_seconds" > synth_seconds.txt
  echo "synth: $top: flow synthesis done in $synth_seconds s"
fi

results=$build/results/asap7/$name/base
netlist=$results/1_2_yosys.v
sdc=$results/1_synth.sdc
[ -s "$netlist" ] && [ -s "$sdc" ] || { echo "synth: $top: netlist or SDC missing"; exit 1; }

# Collect the Liberty files of both corners
eval "$(flow print-WC_LIB_FILES print-BC_LIB_FILES |
  sed -nE 's/^(WC|BC)_LIB_FILES: *(.*)$/\1_libs="\2"/p')"
[ -n "${WC_libs:-}" ] && [ -n "${BC_libs:-}" ] || { echo "synth: $top: corner libraries unknown"; exit 1; }

# Time the netlist at both corners
cat > sta.tcl <<TCL
define_corners WC BC
foreach lib {$WC_libs} { read_liberty -corner WC \$lib }
foreach lib {$BC_libs} { read_liberty -corner BC \$lib }
read_verilog $netlist
link_design $top
read_sdc $sdc
source $root/syn/report.tcl
write_timing_model -scene WC -library_name ${top}_WC model_WC.lib
write_timing_model -scene BC -library_name ${top}_BC model_BC.lib
TCL
echo "synth: $top: static timing at WC and BC"
sta_limit=0
if [ "$limit" -gt 0 ]; then
  sta_limit=$((limit - (SECONDS - start)))
  [ $sta_limit -gt 60 ] || sta_limit=60
fi
rc=0
measured "$sta_limit" sta_peak_kb.txt sta -no_init -no_splash -exit sta.tcl > sta.log 2>&1 || rc=$?
sta_peak_mb=$(peak_mb sta_peak_kb.txt)
if [ $rc -eq 124 ]; then
  echo "synth: $top: static timing STOPPED at the limit of $limit s, log $build/sta.log"
  echo "stopped $((SECONDS - start))" > stopped.txt
  exit 1
elif [ $rc -ne 0 ]; then
  echo "synth: $top: static timing FAILED, log $build/sta.log"
  tail -20 sta.log
  exit 1
fi

[ -s model_WC.lib ] && [ -s model_BC.lib ] || { echo "synth: $top: timing models missing, see $build/sta.log"; exit 1; }

# Refuse a result with unconstrained endpoints or loops
if grep -qiE "unconstrained endpoint|combinational loop" sta.log; then
  echo "synth: $top: constraints incomplete, see $build/sta.log"
  grep -iE "unconstrained endpoint|combinational loop" sta.log | head -5
  exit 1
fi

# Summarize
figure() { sed -nE "s/^jv_$1 (.*)$/\1/p" sta.log | head -1; }
cells=$(figure cells)
flops=$(figure flops)
setup=$(figure setup_slack)
hold=$(figure hold_slack)

# Take the whole unit's area, which a hierarchical report gives for the top module
stat=$build/reports/asap7/$name/base/synth_stat.txt
area=$(sed -nE "s/^ *Chip area for top module .*: *([0-9.]+).*$/\1/p" "$stat" | head -1)
if [ -z "$area" ]; then
  area=$(sed -nE "s/^ *Chip area for module .*: *([0-9.]+).*$/\1/p" "$stat" | head -1)
fi
for value in "$cells" "$flops" "$setup" "$hold" "$area"; do
  [[ "$value" =~ ^-?[0-9]+(\.[0-9]+)?$ ]] || { echo "synth: $top: figure missing in $build/sta.log"; exit 1; }
done
{
  echo "top $top"
  echo "params ${params:-none}"
  echo "flow $mode"
  echo "cells $cells"
  echo "flops $(figure flops)"
  echo "macros $(figure macros)"
  echo "area_um2 $area"
  echo "wc_setup_slack_ps $setup"
  echo "wc_setup_start $(figure setup_start)"
  echo "wc_setup_end $(figure setup_end)"
  echo "wc_setup_levels $(figure setup_levels)"
  echo "bc_hold_slack_ps $hold"
  echo "bc_hold_start $(figure hold_start)"
  echo "bc_hold_end $(figure hold_end)"
  echo "wc_reset_setup_slack_ps $(figure reset_setup_slack)"
  echo "synth_seconds $synth_seconds"
  echo "synth_peak_mb $synth_peak_mb"
  echo "sta_peak_mb $sta_peak_mb"
  echo "total_seconds $((SECONDS - start))"
} > summary.txt
sed "s/^/synth: $top: /" summary.txt

if awk -v s="$setup" -v h="$hold" 'BEGIN { exit !(s < 0 || h < 0) }'; then
  echo "synth: $top: timing NOT met"
  exit 2
fi
echo "synth: $top: timing met"
