#!/usr/bin/env bash
set -euo pipefail

# usage: scripts/coverage_report.sh DATA_DIR LOG...
#
# Merges the coverage data of every run in DATA_DIR, writes the merged data, an lcov file and an
# annotated copy of the sources there, and prints the line and branch coverage of each file of
# rtl/ and of rtl/ as a whole. A point on a line of dv/coverage_exclusions.txt (file:line and a
# reason) is left out. It then adds up the testbench's cover points over the run logs and names
# every point that no run hit. Fails when no data is found, when rtl/ as a whole is below 90% of
# its lines or branches, or when a cover point was not hit.

data=${1:?usage: scripts/coverage_report.sh DATA_DIR LOG...}
shift
target=90
shopt -s nullglob
runs=("$data"/*.*.dat)
[[ ${#runs[@]} -gt 0 ]] || { echo "coverage: no run data in $data"; exit 1; }

verilator_coverage --write "$data/merged.dat" "${runs[@]}" >/dev/null
verilator_coverage --write-info "$data/merged.info" "$data/merged.dat" >/dev/null
rm -rf "$data/annotated"
verilator_coverage --annotate "$data/annotated" "$data/merged.dat" >/dev/null

echo "coverage of ${#runs[@]} runs"
status=0
awk -v target="$target" -v exclusions=dv/coverage_exclusions.txt '
  BEGIN {
    while ((getline entry < exclusions) > 0) {
      sub(/#.*/, "", entry)
      if (split(entry, word, " ") > 0) excluded[word[1]] = 1
    }
  }
  /^SF:/ { file = substr($0, 4); next }
  file !~ /^rtl\// { next }
  /^DA:/ {
    split(substr($0, 4), field, ",")
    if ((file ":" field[1]) in excluded) next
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
  }' "$data/merged.info" || status=1

[[ $# -gt 0 ]] || { echo "coverage: no run logs"; exit 1; }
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
  }' "$@" || status=1
exit $status
