#!/usr/bin/env bash
set -euo pipefail

# usage: scripts/coverage_report.sh OUT_DIR NAME.SEED...
#
# Merges the coverage data that the named runs wrote under BUILD_DIR/coverage, writes the merged
# data, an lcov file and an annotated copy of the sources to OUT_DIR, and prints the line and
# branch coverage of each file of rtl/ and of rtl/ as a whole. A point on a line of
# dv/coverage_exclusions.txt (file:line and a reason) is left out. It then adds up the testbench's
# cover points over the logs of the same runs and names every point that no run hit. Fails when a
# run left no data or no log, when rtl/ as a whole is below 90% of its lines or branches, when an
# exclusion gives no reason or names a line without a point, or when a cover point was not hit.

out=${1:?usage: scripts/coverage_report.sh OUT_DIR NAME.SEED...}
shift
build_dir=${BUILD_DIR:-$(pwd)/build}
target=90
[[ $# -gt 0 ]] || { echo "coverage: no runs named"; exit 1; }

runs=()
logs=()
missing=0
declare -A keys=()
for run in "$@"; do
  name=${run%.*}
  data=$build_dir/coverage/$run.dat
  if [[ -z ${keys[$name]+set} ]]; then
    keys[$name]=$(LIST=tests scripts/sim.sh key "$name")
  fi
  log=$build_dir/tests/${keys[$name]}/run.$run.log
  [[ -f $data ]] || { echo "coverage: run $run wrote no data ($data)"; missing=1; }
  [[ -f $log ]] || { echo "coverage: run $run has no log ($log)"; missing=1; }
  runs+=("$data")
  logs+=("$log")
done
[[ $missing -eq 0 ]] || exit 1

mkdir -p "$out"
verilator_coverage --write "$out/merged.dat" "${runs[@]}" >/dev/null
verilator_coverage --write-info "$out/merged.info" "$out/merged.dat" >/dev/null
rm -rf "$out/annotated"
verilator_coverage --annotate "$out/annotated" "$out/merged.dat" >/dev/null

echo "coverage of ${#runs[@]} runs"
status=0
awk -v target="$target" -v exclusions=dv/coverage_exclusions.txt '
  BEGIN {
    while ((getline entry < exclusions) > 0) {
      sub(/#.*/, "", entry)
      count = split(entry, word, " ")
      if (count == 1) {
        printf "coverage: exclusion %s gives no reason\n", word[1]
        unexplained = 1
      }
      if (count > 0) excluded[word[1]] = 1
    }
  }
  /^SF:/ { file = substr($0, 4); next }
  file !~ /^rtl\// { next }
  /^DA:/ {
    split(substr($0, 4), field, ",")
    if ((file ":" field[1]) in excluded) { used[file ":" field[1]] = 1; next }
    lines[file]++; if (field[2] > 0) lines_hit[file]++
  }
  /^BRDA:/ {
    split(substr($0, 6), field, ",")
    if ((file ":" field[1]) in excluded) next
    branches[file]++; if (field[4] > 0) branches_hit[file]++
  }
  END {
    for (file in lines) {
      line_total += lines[file]; line_hit_total += lines_hit[file]
      branch_total += branches[file]; branch_hit_total += branches_hit[file]
      printf "%-40s lines %5d/%5d %5.1f%%  branches %5d/%5d %5.1f%%\n", file, lines_hit[file],
        lines[file], 100 * lines_hit[file] / lines[file], branches_hit[file], branches[file],
        branches[file] ? 100 * branches_hit[file] / branches[file] : 100 | "sort"
    }
    close("sort")
    line_percent = 100 * line_hit_total / line_total
    branch_percent = 100 * branch_hit_total / branch_total
    printf "%-40s lines %5d/%5d %5.1f%%  branches %5d/%5d %5.1f%%\n", "rtl/ total", line_hit_total,
      line_total, line_percent, branch_hit_total, branch_total, branch_percent
    if (line_percent < target || branch_percent < target) {
      printf "coverage: rtl/ is below the %d%% target\n", target
      exit 1
    }
    for (entry in excluded) {
      if (!(entry in used)) {
        printf "coverage: exclusion %s names no line point\n", entry
        unexplained = 1
      }
    }
    if (unexplained) exit 1
  }' "$out/merged.info" || status=1

awk '
  $2 == "cover" && NF == 4 && $4 ~ /^[0-9]+$/ { hits[$3] += $4 }
  END {
    for (point in hits) {
      points++
      if (hits[point] > 0) covered++
      else print "cover point not hit: " point | "sort"
    }
    close("sort")
    printf "cover points hit: %d of %d\n", covered, points
    exit (points == 0 || covered < points)
  }' "${logs[@]}" || status=1
exit $status
