#!/usr/bin/env bash
# =============================================================================
# job_times.sh : longest jobs of a CI run by processor time
# =============================================================================

set -euo pipefail

build_dir=$1
count=${2:-20}

# Kind and name of every timed job, then its last line of times
list_jobs() {
  local kind=$1 pattern=$2 file name
  for file in $pattern; do
    [[ -f $file ]] || continue
    name=${file#"$build_dir"/}
    name=${name%/time.txt}
    name=${name%.time}
    printf '%s %s %s\n' "$kind" "${name##*/}" "$(tail -n 1 "$file")"
  done
}

{
  list_jobs test "$build_dir/*/time.txt"
  list_jobs model "$build_dir/coverage/*/time.txt"
  list_jobs coverage "$build_dir/coverage/runs/*/time.txt"
  list_jobs mutant "$build_dir/mutants/*.time"
} | awk -v count="$count" '
  NF != 5 { print "unparsed time line: " $0; bad = 1; next }
  {
    cpu = $4 + $5
    line[$1] = line[$1] sprintf("%9.1f %9.1f  %s\n", cpu, $3, $2)
    jobs[$1]++; total_cpu[$1] += cpu; total_wall[$1] += $3; all += cpu
  }
  END {
    for (kind in jobs) {
      printf "%s: %d jobs, %.0f s of processor time, %.0f s of wall time\n",
             kind, jobs[kind], total_cpu[kind], total_wall[kind]
      printf "%9s %9s  %s\n", "cpu s", "wall s", "job"
      cmd = "sort -rn | head -n " count
      printf "%s", line[kind] | cmd
      close(cmd)
      print ""
    }
    printf "all jobs: %.0f s of processor time\n", all
    exit bad
  }'
