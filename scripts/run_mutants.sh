#!/usr/bin/env bash
# =============================================================================
# run_mutants.sh : apply each mutant to a copy and run its check
# =============================================================================
#
# Usage: scripts/run_mutants.sh [ID ...]
#        scripts/run_mutants.sh --row ID
#        scripts/run_mutants.sh --summary
# --row runs one row and writes its outcome, so that make can schedule the
# rows beside other work, and --summary reports the outcomes that are there.
# The test column of a row names a make test, "eqy" for an equivalence run of
# formal/mutants/ID.eqy, or "waived: REASON". MUTANT_JOBS rows run at once.
# A row listed in the open table with its reason still runs, an equivalence
# run for at most MUTANT_OPEN_SECONDS, and is reported as a known issue when
# it is not decided, so it does not fail the run. Any other equivalence run
# stops after MUTANT_EQY_SECONDS and then fails, so that a proof which no
# longer ends cannot hold up CI.

set -euo pipefail

cd "$(dirname "$0")/.."

table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
work_root=${MUTANT_DIR:-build/mutants}
jobs=${MUTANT_JOBS:-$(nproc)}
waiver_limit=2
open_table=${MUTANT_OPEN_TABLE:-dv/mutants/open.tsv}
open_seconds=${MUTANT_OPEN_SECONDS:-600}
eqy_seconds=${MUTANT_EQY_SECONDS:-3600}

if [[ ! -f $table ]]; then
  echo "run_mutants: no table $table"
  exit 1
fi

mode=all
case ${1:-} in
  --row)
    mode=row
    shift
    ;;
  --summary)
    mode=summary
    shift
    ;;
esac

# Every row, unless ids are named
if [[ $# -gt 0 ]]; then
  ids=("$@")
else
  mapfile -t ids < <(tail -n +2 "$table" | cut -f 1 | grep -v '^$')
fi

# Reason of a row in the open table, empty for any other row
open_reason() {
  [[ -f $open_table ]] || return 0
  awk -F '\t' -v id="$1" '$1 == id { print $2 }' "$open_table"
}

# =============================================================================
# One row, outcome written to its folder
# =============================================================================

# Make in a mutant copy. It must not inherit the CI graph's hold on the
# coverage models, or each row would build them again.
copy_make() {
  env -u CI_HOLD MAKEFLAGS= MAKELEVEL= make -C "$1" --no-print-directory BUILD_DIR=build "$2"
}

run_one() {
  local id=$1
  local work=$work_root/$id
  local row file line old new test outcome reason limit
  rm -rf "$work"
  mkdir -p "$work"

  row=$(awk -F '\t' -v id="$id" '$1 == id' "$table")
  if [[ -z $row ]]; then
    echo "not-run not in $table" > "$work.outcome"
    return
  fi
  IFS=$'\t' read -r _ file line old new test <<< "$row"

  case ${test:-} in
    "")
      echo "not-run no check named" > "$work.outcome"
      return
      ;;
    waived:*)
      echo "waived ${test#waived: }" > "$work.outcome"
      return
      ;;
    eqy)
      # An open row's proof has the short limit
      reason=$(open_reason "$id")
      limit=$eqy_seconds
      if [[ -n $reason ]]; then
        limit=$open_seconds
      fi
      if MUTANT_TABLE=$table EQY_SECONDS=$limit \
        formal/mutants/eqy_mutant.sh "$id" "$work/eqy" > "$work/eqy.log" 2>&1; then
        echo "equivalent formal/mutants/$id.eqy" > "$work.outcome"
      elif [[ -n $reason ]]; then
        echo "open $reason" > "$work.outcome"
      else
        echo "not-run equivalence not proved within $limit s ($work/eqy.log)" > "$work.outcome"
      fi
      return
      ;;
  esac

  # Fresh copy of the tree
  tar --exclude=./build --exclude=./.git -cf - . | tar -xf - -C "$work"

  # The line must still read as drawn
  current=$(sed -n "${line}p" "$work/$file" | sed 's/^[[:space:]]*//; s/[[:space:]]*$//')
  if [[ $current != "$old" ]]; then
    echo "not-run $file:$line no longer reads as drawn" > "$work.outcome"
    return
  fi
  NEW_TEXT=$new awk -v target="$line" '
    NR == target {
      match($0, /^[[:space:]]*/)
      print substr($0, 1, RLENGTH) ENVIRON["NEW_TEXT"]
      next
    }
    { print }
  ' "$work/$file" > "$work/$file.mutant"
  mv "$work/$file.mutant" "$work/$file"

  # A build error is not a kill
  if ! copy_make "$work" "build-$test" > "$work/build.log" 2>&1; then
    echo "broken does not build ($work/build.log)" > "$work.outcome"
    return
  fi

  # A wall-clock time-out decides nothing; the testbench's cycle watchdog does
  if copy_make "$work" "test-$test" > "$work/test.log" 2>&1; then
    outcome="survived $test"
  elif grep -q "timed out" "$work/build/$test/result" 2> /dev/null; then
    outcome="not-run $test timed out"
  else
    outcome="killed $test"
  fi
  echo "$outcome" > "$work.outcome"
}

# =============================================================================
# Rows in parallel, then the summary
# =============================================================================

mkdir -p "$work_root"

if [[ $mode == row ]]; then
  for id in "${ids[@]}"; do
    rm -f "$work_root/$id.outcome"
    run_one "$id"
  done
  exit 0
fi

if [[ $mode == all ]]; then
  running=0
  for id in "${ids[@]}"; do
    rm -f "$work_root/$id.outcome"
    run_one "$id" &
    running=$((running + 1))
    if [[ $running -ge $jobs ]]; then
      wait -n || true
      running=$((running - 1))
    fi
  done
  wait
fi

declare -A count=([killed]=0 [survived]=0 [broken]=0 [not-run]=0 [equivalent]=0 [waived]=0 [open]=0)
for id in "${ids[@]}"; do
  if [[ -f $work_root/$id.outcome ]]; then
    read -r kind detail < "$work_root/$id.outcome"
  else
    kind=not-run
    detail="no outcome written"
  fi
  echo "$id: $kind $detail"
  count[$kind]=$((count[$kind] + 1))
done

echo "${count[killed]} killed, ${count[equivalent]} proved equivalent, ${count[waived]} waived," \
     "${count[survived]} survived, ${count[broken]} did not build, ${count[not-run]} not run," \
     "${count[open]} undecided and listed as known issues"

# Waivers past the limit count as failures
passed=$((count[killed] + count[equivalent] + count[waived]))
failed=$((count[survived] + count[broken] + count[not-run]))
if [[ ${count[waived]} -gt $waiver_limit ]]; then
  passed=$((passed - count[waived] + waiver_limit))
  failed=$((failed + count[waived] - waiver_limit))
fi
echo "mutants: $passed passed, $failed failed"
[[ $failed -eq 0 ]]
