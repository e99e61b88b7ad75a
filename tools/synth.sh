#!/bin/sh
set -u

if [ $# -lt 2 ]; then
  echo "usage: tools/synth.sh OUTPUT_FOLDER OPTIONS.. (the options of tools/synth.tcl)" >&2
  exit 2
fi
out=$1
shift
mkdir -p "$out"
rm -f "$out"/*.rpt "$out/summary.txt"
log=$out/synth.log

status=0
gatesyn tools/synth.tcl -out "$out" "$@" > "$log" 2>&1 || status=$?

fail() {
  echo "FAIL $1" | tee -a "$out/summary.txt"
  echo "see $log"
  exit 1
}

if [ $status -ne 0 ]; then
  grep '^ERROR' "$log" | head -n 20
  fail "synthesis exited with $status"
fi
for report in results cells timing estimate memories; do
  [ -s "$out/$report.rpt" ] || fail "no $report.rpt"
done

# RESULT LINE
# The note gives cells, registers, area and the slack by the layout estimate.
result=$(grep '^Note: \[FLOW-040\]' "$log" | tail -n 1)
[ -n "$result" ] || fail "no result note (FLOW-040) in the log"
cells=$(echo "$result" | sed -n 's/.*\] \([0-9]*\) cells.*/\1/p')
registers=$(echo "$result" | sed -n 's/.* \([0-9]*\) of them registers.*/\1/p')
area=$(echo "$result" | sed -n 's/.*area \([0-9.]*\);.*/\1/p')
if echo "$result" | grep -q 'is met with'; then
  slack=$(echo "$result" | sed -n 's/.*met with \([0-9]*\) ps to spare.*/\1/p')
elif echo "$result" | grep -q 'is missed by'; then
  missed=$(echo "$result" | sed -n 's/.*missed by \([0-9]*\) ps.*/\1/p')
  slack=${missed:+-$missed}
elif echo "$result" | grep -q 'period comes to'; then
  spare=$(echo "$result" | sed -n 's/.*period comes to \([0-9]*\) ps under a clock of \([0-9]*\) ps.*/\2 - \1/p')
  slack=${spare:+$(( $spare ))}
else
  slack=
fi
ideal_slack=$(sed -n 's/^worst slack //p' "$out/results.rpt")
period=$(echo "$result" | sed -n 's/.*the clock of \([0-9]*\) ps.*/\1/p')
# The share of the period that synthesis aimed at (SYNTH_AIM) leaves this
# many ps that no path may take.
aim=$(sed -n 's/^Note: \[DSC-AIM\] aim \([0-9.]*\)$/\1/p' "$log")
case " $* " in
  *" -aim "*) [ -n "$aim" ] || fail "an aim was given but the log does not show it (DSC-AIM)" ;;
esac
margin=0
if [ -n "$aim" ] && [ -n "$period" ]; then
  margin=$(awk -v p="$period" -v a="$aim" 'BEGIN { printf "%d", p * (1 - a) }')
fi
headroom=$(sed -n 's/^Note: \[FLOW-041\].*would have some \([0-9]*\) ps to spare.*/\1/p' "$log")
latches=$(awk '$3 ~ /^D[HL]Lx/ { count += $1 } END { print count + 0 }' "$out/cells.rpt")
warnings=$(grep -c '^Warning' "$log")

{
  echo "cells $cells"
  echo "registers $registers"
  echo "area $area"
  echo "aim ${aim:-1}"
  echo "kept_free_ps $margin"
  echo "slack_estimate ${slack:-unknown}"
  echo "slack_ideal_clock $ideal_slack"
  echo "speed_headroom ${headroom:-none}"
  echo "latches $latches"
  echo "warnings $warnings"
} >> "$out/summary.txt"
cat "$out/summary.txt"

# VERDICT
[ -n "$cells" ] && [ -n "$registers" ] && [ -n "$slack" ] || fail "result note not understood: $result"
[ "$latches" -eq 0 ] || fail "$latches latches mapped"
# A netlist that goes on to layout is judged by the layout's own timing, so
# there a miss by the estimate is only reported (SYNTH_SLACK_CHECK=report).
if [ "$slack" -lt "$margin" ]; then
  if [ "${SYNTH_SLACK_CHECK:-fail}" = report ]; then
    echo "NOTE slack $slack ps by the estimate, under the $margin ps kept free (paths in $out/estimate.rpt); the layout decides"
  else
    fail "slack $slack ps by the estimate, under the $margin ps kept free (paths in $out/estimate.rpt)"
  fi
fi
echo "PASS synthesis of $out"
