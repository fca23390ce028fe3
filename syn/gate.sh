#!/usr/bin/env bash
# Gate-level checks of one unit
#
# Usage: syn/gate.sh <unit> [<netlist>]
# The netlist defaults to the one that syn/synth.sh wrote for the unit. Both checks always run. Exit status is
# 0 when both pass, 1 when the X-start reset check fails, 2 when the unit testbench run fails or no run is
# listed for the unit in dv/gate/runs, and 3 when both fail. A check that cannot run counts as failed.

set -uo pipefail

unit=${1:?usage: syn/gate.sh <unit> [<netlist>]}
root=$(cd "$(dirname "$0")/.." && pwd)
netlist=${2:-$root/build/synth/$unit/results/asap7/$unit/base/1_2_yosys.v}

if [ ! -s "$netlist" ]; then
  echo "gate: $unit: netlist $netlist not found"
  exit 3
fi
for tool in iverilog vvp verilator; do
  command -v $tool > /dev/null || { echo "gate: $unit: $tool not found"; exit 3; }
done

# Run the X-start reset check in Icarus, then the unit testbench in Verilator
status=0
python3 "$root/dv/gate/gate.py" xstart "$unit" "$netlist" || status=$((status | 1))
python3 "$root/dv/gate/gate.py" test "$unit" "$netlist" -j "${GATE_JOBS:-2}" || status=$((status | 2))

case $status in
  0) echo "gate: $unit: passed" ;;
  1) echo "gate: $unit: X-start reset check FAILED" ;;
  2) echo "gate: $unit: unit testbench on the netlist FAILED" ;;
  3) echo "gate: $unit: X-start reset check and unit testbench on the netlist FAILED" ;;
esac
exit $status
