#!/usr/bin/env bash
# =============================================================================
# run_mutants.sh : apply each mutant to a copy and run its test
# =============================================================================

set -euo pipefail

cd "$(dirname "$0")/.."

table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
work_root=build/mutants

if [[ ! -f $table ]]; then
  echo "run_mutants: no table $table"
  exit 1
fi

# Every row, unless ids are named
if [[ $# -gt 0 ]]; then
  ids=("$@")
else
  mapfile -t ids < <(tail -n +2 "$table" | cut -f 1 | grep -v '^$')
fi

killed=0
survived=0
broken=0
not_run=0

for id in "${ids[@]}"; do
  row=$(awk -F '\t' -v id="$id" '$1 == id' "$table")
  if [[ -z $row ]]; then
    echo "$id: not in $table"
    not_run=$((not_run + 1))
    continue
  fi
  IFS=$'\t' read -r _ file line old new test <<< "$row"

  if [[ -z ${test:-} ]]; then
    echo "$id: no covering test named"
    not_run=$((not_run + 1))
    continue
  fi

  # Fresh copy of the tree
  work=$work_root/$id
  rm -rf "$work"
  mkdir -p "$work"
  tar --exclude=./build --exclude=./.git -cf - . | tar -xf - -C "$work"

  # The line must still read as drawn
  current=$(sed -n "${line}p" "$work/$file" | sed 's/^[[:space:]]*//; s/[[:space:]]*$//')
  if [[ $current != "$old" ]]; then
    echo "$id: $file:$line no longer reads as drawn"
    not_run=$((not_run + 1))
    continue
  fi
  OLD_TEXT=$old NEW_TEXT=$new awk -v target="$line" '
    NR == target {
      match($0, /^[[:space:]]*/)
      print substr($0, 1, RLENGTH) ENVIRON["NEW_TEXT"]
      next
    }
    { print }
  ' "$work/$file" > "$work/$file.mutant"
  mv "$work/$file.mutant" "$work/$file"

  # A build error is not a kill
  if ! make -C "$work" --no-print-directory BUILD_DIR=build "build-$test" > "$work/build.log" 2>&1; then
    echo "$id: does not build ($work/build.log)"
    broken=$((broken + 1))
    continue
  fi

  # A wall-clock time-out decides nothing; the testbench's cycle watchdog does
  if make -C "$work" --no-print-directory BUILD_DIR=build "test-$test" > "$work/test.log" 2>&1; then
    echo "$id: survived $test"
    survived=$((survived + 1))
  elif grep -q "timed out" "$work/build/$test/result" 2> /dev/null; then
    echo "$id: $test timed out, undecided"
    not_run=$((not_run + 1))
  else
    echo "$id: killed by $test"
    killed=$((killed + 1))
  fi
done

echo "$killed killed, $survived survived, $broken did not build, $not_run not run"
[[ $survived -eq 0 && $broken -eq 0 && $not_run -eq 0 ]]
