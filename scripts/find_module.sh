#!/usr/bin/env bash
# =============================================================================
# find_module.sh : check that modules are defined in file lists
# =============================================================================

set -euo pipefail

if [[ $# -lt 2 ]]; then
  echo "usage: find_module.sh 'MODULE...' FILES.f..." >&2
  exit 2
fi

modules=$1
shift

# Source files of a list, following nested lists
sources() {
  local list=$1
  if [[ ! -f $list ]]; then
    echo "find_module: no file list $list" >&2
    return 1
  fi
  while read -r word rest; do
    case $word in
      "" | "//"* | "#"*) ;;
      -f | -F) sources "$rest" ;;
      -* | +*) ;;
      *) echo "$word" ;;
    esac
  done < "$list"
}

files=()
for list in "$@"; do
  mapfile -t -O "${#files[@]}" files < <(sources "$list")
done

status=0
for module in $modules; do
  if ! grep -qE "^[[:space:]]*module[[:space:]]+$module\b" "${files[@]}"; then
    echo "module $module is not defined in $*"
    status=1
  fi
done
exit $status
