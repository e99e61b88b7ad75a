#!/bin/sh
# Prove a netlist equal to its RTL with eqcheck, against a reference that
# gatesyn writes from the same sources.
set -u

if [ $# -lt 7 ]; then
  echo "usage: tools/equiv.sh FOLDER TOP NETLIST STAGES_FOLDER WALL_SECONDS THREADS LIBERTY.. -- SOURCE_ARGUMENTS.." >&2
  exit 2
fi
folder=$1
top=$2
netlist=$3
stages=$4
wall=$5
threads=$6
shift 6
libraries=
while [ $# -gt 0 ] && [ "$1" != -- ]; do
  libraries="$libraries $1"
  shift
done
[ $# -gt 0 ] && shift

fail() {
  echo "FAIL $1"
  exit 1
}

command -v eqcheck > /dev/null || fail "eqcheck not found"
[ -s "$netlist" ] || fail "no netlist $netlist"
[ -f "$stages/hints.lec" ] || fail "no stages in $stages"

# eqcheck refuses paths through links and inputs in its own folder, so it
# runs in the real folder with plain copies of its inputs one level below.
mkdir -p "$folder"
folder=$(cd "$folder" && pwd -P)
rm -rf "$folder/in" "$folder/eq.log" "$folder/report.json" "$folder/job.yaml"
mkdir -p "$folder/in"
cp "$netlist" "$folder/in/net.v"
cp -R "$stages" "$folder/in/stages"

# REFERENCE
lib_options=
lib_list=
for library in $libraries; do
  lib_options="$lib_options --lib $library"
  lib_list="$lib_list${lib_list:+, }'$library'"
done
gatesyn ref --top "$top" $lib_options -o "$folder/in/ref.v" \
  --findings "$folder/in/findings.txt" "$@" > "$folder/ref.log" 2>&1 \
  || fail "reference not written, see $folder/ref.log"

# Findings of x in the reference are shown. The job keeps golden_x: free,
# so the netlist must agree whatever value such an x takes.
if grep -E -q '^(x|z|undriven|full_case|parallel_case|latch) ' "$folder/in/findings.txt"; then
  echo "reference findings (see $folder/in/findings.txt):"
  grep -E '^(x|z|undriven|full_case|parallel_case|latch) ' "$folder/in/findings.txt" | head -n 20
fi
grep -q '^stop ' "$folder/in/findings.txt" && fail "the reference was stopped, see $folder/in/findings.txt"

# JOB
cat > "$folder/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$lib_list]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
budget_wall_s: $wall
threads: $threads
report_json: 'report.json'
log_file: 'eq.log'
JOB

start=$(date +%s)
status=0
(cd "$folder" && eqcheck --config job.yaml) > "$folder/eqcheck.out" 2>&1 || status=$?
end=$(date +%s)
echo "equivalence_seconds $((end - start))" > "$folder/runtime.txt"
grep 'Verdict' "$folder/eqcheck.out" | tail -n 1
case $status in
  0) echo "PASS $netlist equals the RTL of $top ($((end - start)) s)" ;;
  1) fail "not equivalent (exit 1), see $folder/eqcheck.out" ;;
  2) fail "no answer (exit 2), see $folder/eqcheck.out" ;;
  *) fail "eqcheck exited with $status, see $folder/eqcheck.out" ;;
esac
