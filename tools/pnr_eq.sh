#!/usr/bin/env bash
# =============================================================================
# pnr_eq.sh : eqcheck of one routed unit against its RTL
# =============================================================================

set -euo pipefail

if [ $# -lt 7 ] || [ $# -gt 8 ]; then
  echo "usage: pnr_eq.sh TOP FILES.f DIR DEFINES PARAMETERS LIBS BUDGET_S [BOXES]" >&2
  exit 2
fi

top=$1
files=$2
dir=$3
defines=$4
parameters=$5
libs=$6
budget=$7
boxes=${8:-}

routed=$(ls "$dir"/flow/results/asap7/"$top"/base/6_final.v 2> /dev/null || true)
if [ -z "$routed" ]; then
  echo "pnr_eq: no routed netlist under $dir/flow" >&2
  exit 1
fi
if [ ! -d "$dir/synth/stages" ]; then
  echo "pnr_eq: no synthesis stages in $dir/synth" >&2
  exit 1
fi

# =============================================================================
# Reference and job
# =============================================================================

# eqcheck refuses a path through a symbolic link and inputs in its own
# folder, so it runs in the real unit folder with its inputs in eq/.
work=$(realpath "$dir")
rm -rf "$work/eq" && mkdir "$work/eq"
cp "$routed" "$work/eq/routed.v"

ref_options=(--top "$top" -o "$work/eq/ref.v" --findings "$work/eq/findings.txt")
for define in $defines; do ref_options+=(-D "$define"); done
for parameter in $parameters; do ref_options+=(-G "$parameter"); done
for lib in $libs; do ref_options+=(--lib "$lib"); done

# A module that synthesis kept as a black box is one in the reference too,
# so both sides meet it at its pins.
for box in $boxes; do ref_options+=(--blackbox "$box"); done
gatesyn ref "${ref_options[@]}" -f "$files" > "$work/eq/ref.log" 2>&1 || \
  { tail -n 20 "$work/eq/ref.log"; exit 1; }

cd "$work"

clocks="'clk'"
extra=""
if grep -q '^ *input fe_clk;' eq/routed.v; then
  clocks="'clk', 'fe_clk'"
  extra="control_rule: off"
fi

# An x of the reference may take any value only where the findings name one
golden_x=free
if grep -Eq '^(x|undriven|full_case|parallel_case)\b' eq/findings.txt; then
  golden_x=dont_care
fi

lib_list=$(printf "'%s', " $libs)
cat > eq/job.yaml <<JOB
input_paths:
  - ['eq/ref.v', 'eq/ref.v.boxes']
  - ['eq/routed.v', 'eq/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: [$clocks]
hints: ['synth/stages']
budget_wall_s: $budget
report_json: 'eq/report.json'
log_file: 'eq/eqcheck.log'
$extra
JOB

# =============================================================================
# Proof
# =============================================================================

status=0
eqcheck --config eq/job.yaml > eq/run.log 2>&1 || status=$?
tail -n 5 eq/run.log
case $status in
  0) echo "pnr_eq $top: equivalent" ;;
  1) echo "pnr_eq $top: NOT equivalent" ;;
  2) echo "pnr_eq $top: no answer within the budget, counted as a failure" ;;
  *) echo "pnr_eq $top: check could not run (exit $status)" ;;
esac
exit $status
