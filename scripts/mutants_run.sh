#!/usr/bin/env bash
set -euo pipefail

usage() {
  cat <<'USAGE'
usage: scripts/mutants_run.sh [UNIT...]

Runs the rows of dv/mutants.tsv for the named units (every row when none is named). Each row is
applied to a fresh copy of rtl/ after checking that its line holds exactly the old text, and the
row's test is built and run against the copy with seed MUTANT_SEED (default 1). A mutant is killed
when the test fails, its cycle watchdog included. A build error, a wall-clock time-out or a line
that no longer holds the old text is not a kill. Exits with status 1 unless every row is killed.
Environment: BUILD_DIR (absolute, default ./build), TEST_TIMEOUT, MUTANT_SEED, VERILATOR_JOBS
(default 2).
USAGE
  exit 2
}

[[ ${1:-} == -h || ${1:-} == --help ]] && usage

root=$(pwd)
table=$root/dv/mutants.tsv
build_dir=${BUILD_DIR:-$root/build}
seed=${MUTANT_SEED:-1}
export VERILATOR_JOBS=${VERILATOR_JOBS:-2}
[[ -f $table ]] || { echo "no $table"; exit 1; }
mkdir -p "$build_dir/mutants"

killed=0
other=0
rows=0
while IFS=$'\t' read -r id unit file line old new class test_name; do
  [[ $id =~ ^[0-9]+$ ]] || continue
  if [[ $# -gt 0 && " $* " != *" $unit "* ]]; then
    continue
  fi
  rows=$((rows + 1))
  work=$(mktemp -d "$build_dir/mutants/$id.XXXXXX")
  cp -r "$root/rtl" "$work/rtl"
  ln -s "$root/dv" "$work/dv"

  text=$(sed -n "${line}p" "$work/$file")
  indent=${text%%[![:space:]]*}
  trimmed=$(sed -e 's/^[[:space:]]*//' -e 's/[[:space:]]*$//' <<<"$text")
  if [[ $trimmed != "$old" ]]; then
    verdict="stale (line $line no longer holds the old text)"
  else
    NEW_LINE="$indent$new" perl -i -pe "\$_ = \"\$ENV{NEW_LINE}\\n\" if \$. == $line" "$work/$file"
    key=$("$root/scripts/sim.sh" key "$test_name")
    SRC_ROOT=$work BUILD_DIR=$work/build "$root/scripts/sim.sh" build "$key" >/dev/null
    SRC_ROOT=$work BUILD_DIR=$work/build "$root/scripts/sim.sh" run "$test_name" "$seed" >/dev/null
    outcome=$(cat "$work/build/results/$test_name.$seed")
    case $outcome in
      PASS*) verdict=survived ;;
      *"build failed"*) verdict=no-build ;;
      *"timed out"*) verdict="no kill (wall-clock time-out)" ;;
      FAIL*) verdict=killed ;;
      *) verdict="unknown result: $outcome" ;;
    esac
  fi
  if [[ $verdict == killed ]]; then
    killed=$((killed + 1))
    cp "$work/build/tests/$key/run.$test_name.$seed.log" "$build_dir/mutants/$id.log"
    verdict="killed ($(grep -m1 -E '%(Fatal|Error)' "$build_dir/mutants/$id.log" | cut -c1-100 || true))"
    rm -rf "$work"
  else
    other=$((other + 1))
  fi
  printf '%s\t%s\t%s\t%s:%s\t%s\t%s\n' "$id" "$unit" "$class" "$file" "$line" "$test_name" "$verdict"
done <"$table"

echo "$rows mutants: $killed killed, $other not killed"
[[ $rows -gt 0 && $other -eq 0 ]]
