#!/usr/bin/env bash
# =============================================================================
# eqy_mutant.sh : equivalence of one mutant against the original unit
# =============================================================================
#
# Usage: formal/mutants/eqy_mutant.sh ID [WORK]
# Copies rtl/ twice under WORK (default build/eqy_mutants/ID), applies row ID
# of the mutant table to the gate copy and runs formal/mutants/ID.eqy there.

set -euo pipefail

cd "$(dirname "$0")/../.."

id=$1
root=$PWD
work=${2:-build/eqy_mutants/$id}
table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
config=formal/mutants/$id.eqy

[[ -f $config ]] || { echo "eqy_mutant: no $config"; exit 1; }
row=$(awk -F '\t' -v id="$id" '$1 == id' "$table")
[[ -n $row ]] || { echo "eqy_mutant: $id not in $table"; exit 1; }
IFS=$'\t' read -r _ file line old new _ <<< "$row"

# Gold and gate trees
rm -rf "$work"
mkdir -p "$work"
# The macro models and any wrapper of the row's own proof go with each tree
for tree in gold gate; do
  mkdir -p "$work/$tree"
  cp -r rtl "$work/$tree/"
  cp rtl/*.f "$work/$tree/"
  cp -r dv/macros "$work/$tree/macros"
  for wrapper in formal/mutants/"$id"_*.sv; do
    [[ -f $wrapper ]] && cp "$wrapper" "$work/$tree/"
  done
done

# Line must read as drawn
current=$(sed -n "${line}p" "$work/gate/$file" | sed 's/^[[:space:]]*//; s/[[:space:]]*$//')
if [[ $current != "$old" ]]; then
  echo "eqy_mutant: $file:$line no longer reads as drawn"
  exit 1
fi
NEW_TEXT=$new awk -v target="$line" '
  NR == target {
    match($0, /^[[:space:]]*/)
    print substr($0, 1, RLENGTH) ENVIRON["NEW_TEXT"]
    next
  }
  { print }
' "$work/gate/$file" > "$work/gate/$file.mutant"
mv "$work/gate/$file.mutant" "$work/gate/$file"
if cmp -s "rtl/${file#rtl/}" "$work/gate/$file"; then
  echo "eqy_mutant: $id changed nothing"
  exit 1
fi

# Proof, limited to EQY_SECONDS where set
cd "$work"
if timeout "${EQY_SECONDS:-0}" eqy -f -j "${EQY_JOBS:-$(nproc)}" -d eqy "$root/$config" > eqy.log 2>&1 && [[ -f eqy/PASS ]]; then
  echo "$id: equivalent ($work/eqy.log)"
else
  echo "$id: not proved ($work/eqy.log)"
  exit 1
fi
