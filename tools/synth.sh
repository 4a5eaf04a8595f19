#!/usr/bin/env bash
set -euo pipefail

out=$1
shift
mkdir -p "$out"
log=$out/synth.log
start=$(date +%s)

status=0
gatesyn tools/synth.tcl "out=$out" "$@" >"$log" 2>&1 || status=$?
seconds=$(($(date +%s) - start))
if [ "$status" -ne 0 ]; then
  tail -n 30 "$log"
  echo "synthesis failed (exit $status), see $log"
  exit 1
fi

# SPLIT REPORTS
awk -v dir="$out" '
  /^>>> REPORT / { file = dir "/" $3 ".rpt"; printf "" > file; next }
  /^>>> / { file = ""; next }
  file != "" { print >> file }
' "$log"

for section in timing area results; do
  if [ ! -s "$out/$section.rpt" ]; then
    echo "synthesis report section '$section' is missing, see $log"
    exit 1
  fi
done

slack=$(sed -n 's/^>>> SUMMARY worst_setup_slack_ps //p' "$log")
area=$(sed -n 's/^area \([0-9.eE+-]*\)$/\1/p' "$out/area.rpt" | tail -n 1)
if [ -z "$slack" ] || [ -z "$area" ]; then
  echo "synthesis summary could not be read, see $log"
  exit 1
fi

grep -E '^(Note|Warning): \[(FLOW-04[0-2]|PROOF-001)\]' "$log" || true
echo "netlist and reports: $out"
if [ "$slack" = none ]; then
  echo "worst setup slack: none (no timed path)"
else
  echo "worst setup slack: $slack ps (timing report: ideal clocks, wires by fan-out)"
fi
echo "cell area: $area um^2"
echo "run time: $seconds s"
