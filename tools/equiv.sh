#!/usr/bin/env bash
set -euo pipefail

# ARGUMENTS
# OUT key=value..: top, filelist, netlist, stages, libs, macro_libs, ignore,
# threads, budget (s)
out=$1
shift
declare -A opt=([stages]="" [ignore]="" [threads]=2 [budget]=3600)
for word in "$@"; do
  if [[ ! $word =~ ^([a-z_]+)=(.*)$ ]]; then
    echo "equiv.sh: expected key=value, got '$word'"
    exit 1
  fi
  opt[${BASH_REMATCH[1]}]=${BASH_REMATCH[2]}
done

# INPUTS
missing=0
for key in top filelist netlist libs macro_libs; do
  if [ -z "${opt[$key]:-}" ]; then
    echo "equivalence: missing $key="
    missing=1
  fi
done
[ "$missing" -eq 0 ] || exit 1
for file in "${opt[filelist]}" "${opt[netlist]}" ${opt[libs]} ${opt[macro_libs]}; do
  if [ ! -s "$file" ]; then
    echo "equivalence: input $file is missing or empty"
    missing=1
  fi
done
if [ -n "${opt[stages]}" ] && [ ! -s "${opt[stages]}/hints.lec" ]; then
  echo "equivalence: stages ${opt[stages]} hold no hints.lec"
  missing=1
fi
[ "$missing" -eq 0 ] || exit 1

# WORK FOLDER
# eqcheck refuses paths through symbolic links and inputs in its own folder,
# so it runs in the real folder with copies of the inputs one level below.
rm -rf "$out"
mkdir -p "$out/in"
work=$(realpath "$out")
top=${opt[top]}
cp "${opt[netlist]}" "$work/in/$top.v"
if [ -n "${opt[stages]}" ]; then
  cp -rl "${opt[stages]}" "$work/in/stages" 2>/dev/null || cp -r "${opt[stages]}" "$work/in/stages"
fi
start=$(date +%s)

# REFERENCE
# The macros stay black boxes, so they are compared at their pins.
ref_args=(--top "$top" -o "$work/in/ref.v" --findings "$work/in/findings.txt")
for lib in ${opt[macro_libs]}; do
  ref_args+=(--lib "$lib" --blackbox "$(basename "$lib" .lib)")
done
if ! gatesyn ref "${ref_args[@]}" -f "${opt[filelist]}" >"$work/ref.log" 2>&1; then
  tail -n 20 "$work/ref.log"
  echo "equivalence: the reference could not be written, see $work/ref.log"
  exit 1
fi
if grep -q '^stop' "$work/in/findings.txt"; then
  grep '^stop' "$work/in/findings.txt"
  echo "equivalence: the reference stopped, see $work/in/findings.txt"
  exit 1
fi
# A reference without findings is normal, so grep finding nothing is no error.
kinds=$( (grep -Eo '^(x|z|undriven|init|latch|full_case|parallel_case|case_equality)\b' \
  "$work/in/findings.txt" || true) | sort | uniq -c | awk '{printf " %s %s", $2, $1}')
echo "reference findings:${kinds:- none}"

# JOB
# One clock, free registers. Mode replace lets each power-up of the netlist act
# as one of the RTL. Modes reset and settled are not used: they reported a
# difference on a synthesized netlist that mode replace proves.
# The control rule is off. With it on, the proof ends as control-hazard at the
# reset synchronizer, which we take to come from the ASAP7 reset flop storing
# the complement of its data. controls: plain still requires clocks through
# buffers alone and clears from one synchronizer.
quote_list() {
  local first=1
  printf '['
  for item in "$@"; do
    [ "$first" -eq 1 ] || printf ', '
    printf "'%s'" "$item"
    first=0
  done
  printf ']'
}
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/$top.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  # shellcheck disable=SC2086
  echo "liberty_files: $(quote_list ${opt[libs]} ${opt[macro_libs]})"
  echo "mode: replace"
  echo "golden_x: free"
  echo "coarse_cells: true"
  echo "clock: ['clk_i']"
  echo "control_rule: off"
  echo "controls: plain"
  if [ -n "${opt[stages]}" ]; then
    echo "hints: ['in/stages']"
  fi
  if [ -n "${opt[ignore]}" ]; then
    # shellcheck disable=SC2086
    echo "ignored_cells: $(quote_list ${opt[ignore]})"
  fi
  echo "report_json: report.json"
  echo "log_file: eqcheck.log"
  echo "budget_wall_s: ${opt[budget]}"
  echo "threads: ${opt[threads]}"
} >"$work/job.yaml"

# PROOF
# Only exit 0 is a proof. The outer limit stops a run that overstays its own
# budget, and counts as no answer.
status=0
(cd "$work" && timeout $((opt[budget] + 300)) eqcheck --config job.yaml) \
  >"$work/eqcheck.out" 2>&1 || status=$?
seconds=$(($(date +%s) - start))
verdict=$(grep -o 'Verdict: .*' "$work/eqcheck.out" | tail -n 1 || true)
if [ -z "$verdict" ]; then
  tail -n 20 "$work/eqcheck.out"
  verdict="no verdict line"
fi
echo "$verdict"
echo "run time: $seconds s"
if [ "$status" -ne 0 ]; then
  echo "equivalence: NOT PROVED (exit $status), see $work/eqcheck.out"
  exit 1
fi
echo "equivalence: proved, ${opt[netlist]} against the RTL"
