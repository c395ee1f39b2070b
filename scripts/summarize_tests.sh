#!/usr/bin/env bash
# =============================================================================
# summarize_tests.sh : pass and fail summary of a test run
# =============================================================================

set -euo pipefail

build_dir=$1
tests=$2
known_failing=$3

passed=0
failed=0
known=0

# Known-failing names must be real tests
for name in $known_failing; do
  if [[ " $tests " != *" $name "* ]]; then
    echo "KNOWN_FAILING names $name, which is no test"
    failed=$((failed + 1))
  fi
done

# One line per test
for name in $tests; do
  result_file=$build_dir/$name/result
  if [[ -f $result_file ]]; then
    result=$(head -n 1 "$result_file")
  else
    result="FAIL no result file"
  fi

  listed=no
  [[ " $known_failing " == *" $name "* ]] && listed=yes

  if [[ $result == PASS* ]]; then
    passed=$((passed + 1))
    if [[ $listed == yes ]]; then
      echo "PASS        $name (listed as known failing, take it off the list)"
    else
      echo "PASS        $name"
    fi
  elif [[ $listed == yes ]]; then
    known=$((known + 1))
    echo "KNOWN ISSUE $name: ${result#FAIL } ($build_dir/$name/sim.log)"
  else
    failed=$((failed + 1))
    echo "FAIL        $name: ${result#FAIL } ($build_dir/$name/sim.log)"
  fi
done

# An empty suite is not a pass
if [[ -z ${tests// /} ]]; then
  echo "no tests are defined"
  failed=$((failed + 1))
fi

if [[ $known -gt 0 ]]; then
  echo "$known known issue(s), not counted as failures"
fi
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
