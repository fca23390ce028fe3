#!/usr/bin/env bash
# Lay out and check one block
#
# Usage: syn/pnr.sh <unit> | <unit>.<module>
# A unit is synthesized from rtl/<unit>.f by the flow. A module block takes
# the module (a module name such as jv_recw_addr, or an instance path such as
# u_store.u_bank_a) from the hierarchical netlist of HIER=1 syn/synth.sh
# <unit>, which is run first when build/synth/<unit> holds no such netlist or
# an older one than the sources. PNR_LIMIT=<seconds> stops the run (10800 by
# default) and PNR_CORES sets the flow's threads (4 by default). Exit status 0
# when every check passes, 1 otherwise.

set -euo pipefail

block=${1:?usage: syn/pnr.sh <unit> | <unit>.<module>}
[[ "$block" =~ ^[A-Za-z0-9_]+(\.[A-Za-z0-9_.]+)?$ ]] || { echo "pnr: $block: not a block name"; exit 1; }
root=$(cd "$(dirname "$0")/.." && pwd)
flow_home=${FLOW_HOME:-/opt/orfs/flow}
build=$root/build/pnr/$block
limit=${PNR_LIMIT:-10800}
cores=${PNR_CORES:-4}
cell_limit=40000
unit=${block%%.*}
module=${block#"$unit"}
module=${module#.}
start=$SECONDS

# Run the flow as a make of its own, because the flags of make pnr (-k, -j) break its order of steps
unset MAKEFLAGS MFLAGS MAKELEVEL MAKEOVERRIDES

rm -rf "$build"
mkdir -p "$build"
cd "$build"

# Keep every figure for the summary, with a dash until it is known
keys=(block form design synth_cells cells area_um2 die_um macros wc_setup_slack_ps wc_hold_slack_ps
  bc_setup_slack_ps bc_hold_slack_ps grt_overflow unrouted_nets drc_violations run_seconds peak_mb)
declare -A value
for key in "${keys[@]}"; do value[$key]=-; done
value[block]=$block
failures=()

# Write the summary and the verdict, then leave
finish() {
  value[run_seconds]=$((SECONDS - start))
  value[peak_mb]=$(grep -E '^[0-9]+$' peak_kb.txt 2> /dev/null | sort -n | tail -1 |
    awk '{ printf "%d", ($1 + 1023) / 1024 }' || true)
  [ -n "${value[peak_mb]}" ] || value[peak_mb]=-
  {
    for key in "${keys[@]}"; do echo "$key ${value[$key]}"; done
    if [ ${#failures[@]} -eq 0 ]; then
      echo "result pass"
    else
      echo "result fail"
      for failure in "${failures[@]}"; do echo "failure $failure"; done
    fi
  } > summary.txt
  sed "s/^/pnr: $block: /" summary.txt
  if [ ${#failures[@]} -eq 0 ]; then exit 0; fi
  exit 1
}

# Stop at the first failure that leaves nothing to check
give_up() {
  failures+=("$1")
  echo "pnr: $block: $1"
  finish
}

[ -f "$root/rtl/$unit.f" ] || give_up "rtl/$unit.f not found"
[ -f "$flow_home/Makefile" ] || give_up "no flow in $flow_home"

# Run a command in the time left, adding its peak memory to peak_kb.txt
remaining() {
  echo $((limit - (SECONDS - start)))
}
measured() {
  local seconds rc=0
  seconds=$(remaining)
  [ "$seconds" -gt 0 ] || return 124
  /usr/bin/time -f %M -a -o peak_kb.txt timeout "$seconds" "$@" || rc=$?
  return $rc
}

# Run one flow target, and give up on a crash or the time limit
flow_args=(DESIGN_CONFIG="$root/syn/config.mk" TOP="$unit" FLOW_HOME="$flow_home" NUM_CORES="$cores"
  JV_NICKNAME="$block")
flow_step() {
  local label=$1 rc=0
  shift
  echo "pnr: $block: $label started $(date +%T), log $build/flow.log"
  TMPDIR=/tmp measured make --no-print-directory -f "$flow_home/Makefile" "${flow_args[@]}" "$@" \
    >> flow.log 2>&1 || rc=$?
  if [ $rc -eq 124 ]; then
    give_up "$label stopped at the time limit of $limit s"
  elif [ $rc -ne 0 ]; then
    grep -E "^\[?ERROR|^Error|error:" flow.log | tail -5 || tail -5 flow.log
    give_up "$label failed (exit status $rc), see $build/flow.log"
  fi
}

# Refuse a unit that make synth found past the limit
synth_summary=$root/build/synth/$unit/summary.txt
if [ -z "$module" ]; then
  [ -f "$synth_summary" ] || give_up "no make synth figures of $unit, run make synth first"
  cells=$(awk '$1 == "cells" { print $2 }' "$synth_summary")
  [[ "$cells" =~ ^[0-9]+$ ]] || give_up "no cell count in $synth_summary"
  if [ "$cells" -gt $cell_limit ]; then
    value[synth_cells]=$cells
    give_up "$cells cells after synthesis, past the layout limit of 40,000 cells"
  fi
fi

if [ -z "$module" ]; then
  value[form]=unit
  value[design]=$unit
else
  value[form]=module
  synth_build=$root/build/synth/$unit
  netlist=$synth_build/results/asap7/$unit/base/1_2_yosys.v

  # Synthesize the unit by module when its hierarchical netlist is missing or older than a source
  exec 9> "$root/build/synth_$unit.lock"
  flock 9
  fresh=0
  if [ -s "$netlist" ] && [ "$(cat "$synth_build/flow_mode.txt" 2> /dev/null)" = hierarchical ]; then
    fresh=1
    sources=$(make --no-print-directory -f "$flow_home/Makefile" "${flow_args[@]}" print-VERILOG_FILES 2> /dev/null |
      sed -n 's/^VERILOG_FILES: //p')
    [ -n "$sources" ] || give_up "source list of $unit unknown"
    for source in $sources; do
      if [ "$source" -nt "$netlist" ]; then fresh=0; fi
    done
  fi
  if [ $fresh -eq 0 ]; then
    echo "pnr: $block: hierarchical synthesis of $unit, log $build/synth.log"
    rc=0
    HIER=1 SYNTH_LIMIT=$(remaining) measured "$root/syn/synth.sh" "$unit" > synth.log 2>&1 || rc=$?
    if [ $rc -eq 124 ]; then
      give_up "hierarchical synthesis of $unit stopped at the time limit of $limit s"
    elif [ $rc -ne 0 ] && [ $rc -ne 2 ]; then
      give_up "hierarchical synthesis of $unit failed, see $build/synth.log"
    fi
  fi
  flock -u 9

  # Find the module by its name or its instance path
  full=$(sed -nE 's/^module \\?([^ (]+).*$/\1/p' "$netlist" |
    awk -v unit="$unit" -v want="$module" '$0 == want || index($0, want "$") == 1 ||
      substr($0, length($0) - length(unit "." want) + 1) == unit "." want')
  if [ -z "$full" ]; then
    give_up "no module $module in $netlist"
  elif [ "$(echo "$full" | wc -l)" -gt 1 ]; then
    give_up "$module names several modules: $(echo $full)"
  fi

  # Give the module a plain name, because the flow passes DESIGN_NAME through make and the shell
  design=${full%%\$*}
  if [ "$design" != "$full" ] && grep -qE "^module \\\\?$design[ (]" "$netlist"; then
    give_up "module $design exists beside $full"
  fi
  value[design]=$design
  awk -v old="module \\\\$full " -v new="module $design " \
    'index($0, old) == 1 { $0 = new substr($0, length(old) + 1) } { print }' "$netlist" > module.v
  grep -qE "^module $design[ (]" module.v || give_up "module $full not renamed in module.v"
  echo "pnr: $block: module $full of $netlist as $design"
  flow_args+=(JV_MODULE="$design" JV_NETLIST="$build/module.v")
fi
echo "$(date +%T) started" > flow.log

# Synthesize or take the netlist, and refuse a block past the limit
flow_step synthesis synth
nickname_dir=asap7/$block/base
results=$build/results/$nickname_dir
logs=$build/logs/$nickname_dir
reports=$build/reports/$nickname_dir
rc=0
measured make --no-print-directory -f "$flow_home/Makefile" "${flow_args[@]}" run \
  RUN_SCRIPT="$root/syn/pnr.tcl" RUN_LOG_NAME_STEM=jv_size JV_PNR_STEP=size > size.log 2>&1 || rc=$?
if [ $rc -eq 124 ]; then
  give_up "cell count stopped at the time limit of $limit s"
elif [ $rc -ne 0 ]; then
  give_up "cell count failed, see $build/size.log"
fi
value[synth_cells]=$(sed -nE 's/^jv_synth_cells ([0-9]+)$/\1/p' size.log)
[ -n "${value[synth_cells]}" ] || give_up "no cell count in $build/size.log"
if [ "${value[synth_cells]}" -gt $cell_limit ]; then
  give_up "${value[synth_cells]} cells after synthesis, past the layout limit of 40,000 cells"
fi
echo "pnr: $block: ${value[synth_cells]} cells after synthesis"

# Place, route and extract
flow_step "floorplan to detailed route" route
flow_step "final report with extraction" "./logs/$nickname_dir/6_report.log" \
  "./results/$nickname_dir/6_final.sdc"

# Time the routed design at both corners with the extracted parasitics
echo "pnr: $block: checks started $(date +%T), log $build/check.log"
rc=0
measured make --no-print-directory -f "$flow_home/Makefile" "${flow_args[@]}" run \
  RUN_SCRIPT="$root/syn/pnr.tcl" RUN_LOG_NAME_STEM=jv_check JV_PNR_STEP=final > check.log 2>&1 || rc=$?
if [ $rc -eq 124 ]; then
  give_up "checks stopped at the time limit of $limit s"
elif [ $rc -ne 0 ] || grep -q "^\[ERROR" check.log; then
  give_up "checks failed, see $build/check.log"
fi

# Read a figure of the check log, failing the block when it is missing
number='^-?[0-9]+(\.[0-9]+)?$'
take() {
  local found
  found=$(sed -nE "s/^jv_$1 (.*)$/\1/p" check.log | tail -1)
  if [[ "$found" =~ $number || ( "$1" = die_um && "$found" =~ ^[0-9.]+x[0-9.]+$ ) ]]; then
    value[$2]=$found
  else
    failures+=("no $1 figure in $build/check.log")
  fi
}
take cells cells
take macros macros
take area_um2 area_um2
take die_um die_um
take unrouted_nets unrouted_nets
take wc_setup_slack wc_setup_slack_ps
take wc_hold_slack wc_hold_slack_ps
take bc_setup_slack bc_setup_slack_ps
take bc_hold_slack bc_hold_slack_ps

# Check routing, timing and constraints
for key in wc_setup_slack_ps wc_hold_slack_ps bc_setup_slack_ps bc_hold_slack_ps; do
  if [[ "${value[$key]}" =~ $number ]] && awk -v slack="${value[$key]}" 'BEGIN { exit !(slack < 0) }'; then
    failures+=("negative ${key%_ps} ${value[$key]} ps")
  fi
done
if [ "${value[unrouted_nets]}" != - ] && [ "${value[unrouted_nets]}" -ne 0 ]; then
  failures+=("${value[unrouted_nets]} nets without a routed wire")
fi
[ "$(sed -n 's/^jv_design_routed //p' check.log)" = 1 ] || failures+=("design_is_routed did not pass")
case "$(sed -n 's/^jv_constraints_clean //p' check.log)" in
  1) ;;
  0) failures+=("unconstrained endpoints or missing clocks, see $build/check.log") ;;
  *) failures+=("no constraint check in $build/check.log") ;;
esac

# Take the total overflow of the last global route congestion report
overflow=$(awk '/GRT-0096\] Final congestion report/ { report = 1; total = "" }
  report && /^Total/ { total = $NF; report = 0 } END { print total }' "$logs/5_1_grt.log" 2> /dev/null || true)
if [[ "$overflow" =~ ^[0-9]+$ ]]; then
  value[grt_overflow]=$overflow
  [ "$overflow" -eq 0 ] || failures+=("global route overflow $overflow")
else
  failures+=("no global route congestion report in $logs/5_1_grt.log")
fi

# Take the router's last violation count and the count of its final DRC report
drc_log=$(sed -nE 's/.*Number of violations = ([0-9]+).*/\1/p' "$logs/5_2_route.log" 2> /dev/null | tail -1)
if [ ! -f "$reports/5_route_drc.rpt" ]; then
  failures+=("no router DRC report $reports/5_route_drc.rpt")
elif [[ ! "$drc_log" =~ ^[0-9]+$ ]]; then
  failures+=("no violation count in $logs/5_2_route.log")
else
  drc_report=$(grep -c "violation type" "$reports/5_route_drc.rpt" || true)
  drc_lines=$(grep -c "[^[:space:]]" "$reports/5_route_drc.rpt" || true)
  value[drc_violations]=$drc_log
  if [ "$drc_report" -eq 0 ] && [ "$drc_lines" -ne 0 ]; then
    failures+=("violations of $reports/5_route_drc.rpt not parsed")
  elif [ "$drc_log" -ne 0 ] || [ "$drc_report" -ne 0 ]; then
    failures+=("$drc_log router DRC violations at the last iteration, $drc_report in 5_route_drc.rpt")
  fi
fi

# Start the synthesized netlist from X through reset in Icarus, and run the unit's listed testbench run on it
netlist=$results/1_2_yosys.v
echo "pnr: $block: gate-level checks of $netlist, log $build/gate.log"
: > gate.log
python3 "$root/dv/gate/gate.py" xstart "${value[design]}" "$netlist" >> gate.log 2>&1 ||
  failures+=("X-start reset check of the synthesized netlist failed, see $build/gate.log")
if [ "${value[form]}" = unit ]; then
  if grep -qE "^${value[design]} " "$root/dv/gate/runs"; then
    python3 "$root/dv/gate/gate.py" test "${value[design]}" "$netlist" >> gate.log 2>&1 ||
      failures+=("testbench run on the synthesized netlist failed, see $build/gate.log")
  else
    echo "pnr: $block: no testbench run listed in dv/gate/runs" | tee -a gate.log
  fi
fi

finish
