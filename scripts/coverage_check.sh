#!/usr/bin/env bash
# =============================================================================
# coverage_check.sh : coverage summary against its targets
# =============================================================================

set -euo pipefail

dir=$1
exclusions=$2
line_target=$3
branch_target=$4
status=0

# Runs
while read -r run result; do
  run=${run%:}
  [[ $result == PASS ]] && continue
  if awk -v r="$run" '$1 == "failing" && $2 == r { found = 1 } END { exit !found }' "$exclusions"; then
    echo "coverage: $run $result, a known failure"
  else
    echo "COVERAGE FAIL $run $result"
    status=1
  fi
done < "$dir/runs.txt"

# Every file with a coverage_off pragma is listed with its reason
for file in $(grep -rl 'verilator coverage_off' rtl || true); do
  if ! awk -v f="$file" '$1 == "pragma" && $2 == f { found = 1 } END { exit !found }' "$exclusions"; then
    echo "COVERAGE FAIL $file has coverage_off pragmas but no entry in $exclusions"
    status=1
  fi
done

# Line and branch figures from the summary
for kind in lines branches; do
  target=$line_target
  [[ $kind == branches ]] && target=$branch_target
  figure=$(sed -n "s/^ *$kind\.*: \([0-9.]*\)% .*/\1/p" "$dir/summary.txt")
  if [[ -z $figure ]]; then
    echo "COVERAGE FAIL no $kind figure in $dir/summary.txt"
    status=1
  elif awk -v f="$figure" -v t="$target" 'BEGIN { exit !(f < t) }'; then
    echo "COVERAGE FAIL $kind $figure % below $target %"
    status=1
  else
    echo "coverage: $kind $figure % (target $target %)"
  fi
done

# Cover points, each name followed by its count line in the hierarchy
# report. A checker bound into several testbenches counts as hit when any
# of its instances was hit, so a point is named by instance and property.
awk '/^ *[^ ]*\.cover_[^ ]*$/ { name = $1; next }
     name != "" && $1 == "user" {
       count = split(name, part, ".")
       key = part[count - 1] "." part[count]
       if (!(key in hit)) hit[key] = 0
       if ($4 != "(0/1)") hit[key] = 1
       name = ""
     }
     END { for (key in hit) print key, (hit[key] ? "hit" : "missed") }' \
  "$dir/covers.txt" | sort > "$dir/covers_hit.txt"
if [[ ! -s $dir/covers_hit.txt ]]; then
  echo "COVERAGE FAIL no cover points in $dir/covers.txt"
  status=1
fi
echo "coverage: $(grep -c ' hit$' "$dir/covers_hit.txt") of $(wc -l < "$dir/covers_hit.txt") cover points hit"
while read -r point result; do
  known=$(awk -v p="${point#*.}" '$1 == "missed" && $2 == p' "$exclusions")
  if [[ $result == missed && -z $known ]]; then
    echo "COVERAGE FAIL $point never hit"
    status=1
  elif [[ $result == missed ]]; then
    echo "coverage: $point never hit, a known miss"
  elif [[ -n $known ]]; then
    echo "coverage: $point hit, but listed as a known miss"
  fi
done < "$dir/covers_hit.txt"

exit $status
