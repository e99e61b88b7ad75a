#!/bin/sh
# Place and route a gatesyn netlist with laypnr under OpenROAD-flow-scripts.
set -u

if [ $# -lt 5 ]; then
  echo "usage: tools/layout.sh OUTPUT_FOLDER NETLIST SDC CONFIG NICKNAME [VARIABLE=VALUE..]" >&2
  exit 2
fi
out=$(mkdir -p "$1" && cd "$1" && pwd -P)
netlist=$(readlink -f "$2")
sdc=$(readlink -f "$3")
config=$(readlink -f "$4")
nickname=$5
shift 5

flow_home=${FLOW_HOME:-/opt/orfs/flow}
laypnr=$(command -v laypnr) || { echo "FAIL laypnr not found"; exit 1; }
[ -f "$flow_home/Makefile" ] || { echo "FAIL no flow in $flow_home"; exit 1; }
[ -s "$netlist" ] || { echo "FAIL no netlist $netlist"; exit 1; }

# The flow starts from the netlist: it is put where the flow's own synthesis
# would leave it, and make is told to take it as it is (-o).
results=$out/results/asap7/$nickname/base
rm -rf "$out/results" "$out/logs" "$out/reports" "$out/objects"
mkdir -p "$results"
cp "$netlist" "$results/1_2_yosys.v"
cp "$sdc" "$results/1_2_yosys.sdc"

# The sign-off hook of syn/ sources this for the checks that only this
# tool has.
SIGNOFF_EXTRA_TCL=$(cd "$(dirname "$0")" && pwd -P)/layout_wiring.tcl
export SIGNOFF_EXTRA_TCL

log=$out/flow.log
status=0
start=$(date +%s)
make -C "$out" -f "$flow_home/Makefile" DESIGN_CONFIG="$config" WORK_HOME="$out" \
  FLOW_HOME="$flow_home" OPENROAD_EXE="$laypnr" \
  -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc" \
  "$@" finish > "$log" 2>&1 || status=$?
end=$(date +%s)
echo "layout_seconds $((end - start))" > "$out/runtime.txt"

if [ $status -ne 0 ]; then
  grep -E '^\[ERROR|^Error|Error [0-9]' "$log" | tail -n 20
  echo "FAIL the flow exited with $status, see $log"
  exit 1
fi
echo "layout of $nickname done in $((end - start)) s, see $out"
