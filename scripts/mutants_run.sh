#!/usr/bin/env bash
set -euo pipefail

usage() {
  cat <<'USAGE'
usage: scripts/mutants_run.sh plan [UNIT...]
       scripts/mutants_run.sh run ID SEED
       scripts/mutants_run.sh summary ID...

Runs the rows of dv/mutants.tsv, normally through make mutants. The plan command prints id=test
for the rows of the named units (every row when none is named). The run command applies one row
to a fresh copy of rtl/ after checking that its line holds exactly the old text, then builds the
row's test against the copy and runs it with SEED. The build shares the compiler cache of the
unmutated build, so only the C++ of the mutated module is compiled again. A mutant runs only
when its test passed unmutated with that seed, and is skipped with that reason otherwise. A
mutant is killed when the test fails, its cycle watchdog included. A build error, a wall-clock
time-out or a line that no longer holds the old text is not a kill. The verdict line ends with
the wall and CPU times of the mutant's front end and C++ compile. The summary prints every
row's verdict and exits with status 1 unless every row that ran was killed or is a survivor
waived in dv/mutants_waived.txt ("id reason" per line, at most two).
Environment: BUILD_DIR (absolute, default ./build), TEST_TIMEOUT, VERILATOR_JOBS, CCACHE_DIR.
USAGE
  exit 2
}

root=$(pwd)
table=$root/dv/mutants.tsv
waivers=$root/dv/mutants_waived.txt
build_dir=${BUILD_DIR:-$root/build}
export CCACHE_DIR=${CCACHE_DIR:-$build_dir/ccache}
[[ -f $table ]] || { echo "no $table"; exit 1; }

rows() {
  awk -F'\t' '$1 ~ /^[0-9]+$/' "$table"
}

case ${1:-} in
  plan)
    shift
    rows | while IFS=$'\t' read -r id unit _ _ _ _ _ test_name; do
      if [[ $# -eq 0 || " $* " == *" $unit "* ]]; then
        echo "$id=$test_name"
      fi
    done
    ;;

  run)
    [[ $# -eq 3 ]] || usage
    id=$2
    seed=$3
    IFS=$'\t' read -r _ unit file line old new class test_name < <(rows | awk -F'\t' -v id="$id" '$1 == id')
    mkdir -p "$build_dir/mutants"
    verdict_file=$build_dir/mutants/$id.verdict
    rm -f "$verdict_file"
    build_time=
    baseline=$build_dir/results/$test_name.$seed
    if [[ ! -f $baseline ]] || ! grep -q '^PASS' "$baseline"; then
      verdict="skipped (test $test_name seed $seed does not pass unmutated)"
    else
      work=$(mktemp -d "$build_dir/mutants/$id.XXXXXX")
      cp -r "$root/rtl" "$work/rtl"
      ln -s "$root/dv" "$work/dv"
      text=$(sed -n "${line}p" "$work/$file")
      indent=${text%%[![:space:]]*}
      trimmed=$(sed -e 's/^[[:space:]]*//' -e 's/[[:space:]]*$//' <<<"$text")
      if [[ $trimmed != "$old" ]]; then
        verdict="stale (line $line no longer holds the old text)"
      else
        NEW_LINE="$indent$new" perl -i -pe "\$_ = \"\$ENV{NEW_LINE}\\n\" if \$. == $line" \
          "$work/$file"
        key=$("$root/scripts/sim.sh" key "$test_name")
        SRC_ROOT=$work BUILD_DIR=$work/build "$root/scripts/sim.sh" build "$key" >/dev/null
        SRC_ROOT=$work BUILD_DIR=$work/build "$root/scripts/sim.sh" run "$test_name" "$seed" \
          >/dev/null
        build_time=$(grep '^front end' "$work/build/tests/$key/build.log" | tail -n 1 || true)
        outcome=$(head -n 1 "$work/build/results/$test_name.$seed")
        log=$work/build/tests/$key/run.$test_name.$seed.log
        case $outcome in
          PASS*) verdict=survived ;;
          *"build failed"*)
            verdict=no-build
            cp "$work/build/tests/$key/build.log" "$build_dir/mutants/$id.build.log"
            ;;
          *": timed out after "*) verdict="no kill (wall-clock time-out)" ;;
          FAIL*)
            verdict="killed ($(grep -m1 -E '%(Fatal|Error)|^\[[0-9]+\] ERROR' "$log" | cut -c1-100 || true))"
            ;;
          *) verdict="unknown result: $outcome" ;;
        esac
        [[ -f $log ]] && cp "$log" "$build_dir/mutants/$id.log"
      fi
      rm -rf "$work"
    fi
    printf '%s\t%s\t%s\t%s:%s\t%s\t%s\t%s\n' "$id" "$unit" "$class" "$file" "$line" "$test_name" \
      "$verdict" "${build_time:-}" | tee "$verdict_file"
    ;;

  summary)
    shift
    killed=0
    skipped=0
    waived=0
    other=0
    declare -A reasons=()
    if [[ -f $waivers ]]; then
      while read -r id reason; do
        [[ -z $id || $id == \#* ]] && continue
        reasons[$id]=$reason
      done <"$waivers"
    fi
    if [[ ${#reasons[@]} -gt 2 ]]; then
      echo "more than two mutants are waived in $waivers"
      other=1
    fi
    for id in "$@"; do
      verdict_file=$build_dir/mutants/$id.verdict
      if [[ -f $verdict_file ]]; then
        verdict=$(cut -f6 "$verdict_file")
      else
        verdict="no verdict"
      fi
      if [[ $verdict == survived && -n ${reasons[$id]+set} ]]; then
        verdict="waived (${reasons[$id]})"
      fi
      if [[ -f $verdict_file ]]; then
        printf '%s\t%s\n' "$(cut -f1-5 "$verdict_file")" "$verdict"
      else
        printf '%s\t%s\n' "$id" "$verdict"
      fi
      case $verdict in
        killed*) killed=$((killed + 1)) ;;
        skipped*) skipped=$((skipped + 1)) ;;
        waived*) waived=$((waived + 1)) ;;
        *) other=$((other + 1)) ;;
      esac
    done
    echo "$# mutants: $killed killed, $waived waived, $other not killed, $skipped skipped"
    [[ $# -gt 0 && $other -eq 0 ]]
    ;;

  *)
    usage
    ;;
esac
