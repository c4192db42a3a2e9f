#!/usr/bin/env bash
set -euo pipefail

usage() {
  cat <<'USAGE'
usage: scripts/sim.sh list
       scripts/sim.sh plan
       scripts/sim.sh key NAME
       scripts/sim.sh seeds NAME
       scripts/sim.sh build KEY
       scripts/sim.sh run NAME SEED
       scripts/sim.sh summary
       scripts/sim.sh slot COMMAND...

Builds and runs the self-checking tests from the repository root. Unit tests are found as
dv/unit/<unit>/tb.f with top module tb_<unit>. Further tests and configurations are listed in
dv/tests.list, one per line as "name | file list | top | build options | run options | seeds".
With LIST=regress only the runs of dv/regress.list, in the same format, are listed. Tests with
the same file list, top and build options share one build, whose KEY the key command prints.
The seeds field is optional and replaces SEEDS for that test.

A build runs the Verilator front end, at most one per 8 GiB of memory at a time, and then
compiles the C++ through make, inside the caller's make job server when there is one and with
VERILATOR_JOBS jobs otherwise, and through ccache when it is installed.

A run passes only if it exits with status 0 within TEST_TIMEOUT seconds and prints a line that is
exactly "TEST PASSED". The time-out is a backstop far above every run time, because the testbench's
cycle watchdog decides a hang. A run that prints "simulated N cycles" (every run of tb_top does)
also reports its cycles per CPU second, and any other run its CPU time, in its log and on the line
the run command prints. A run of tb_top that fails prints "stopped at cycle N, seed S", and its
result line gives that cycle. A build reports the wall and CPU time of its front end and of its C++
compile in the same way. The result of a failing run also records its failures in order: each
ERROR line without its cycle and the word ERROR, or when there is none the simulator's first
%Error or %Fatal line (a failed RTL assertion), or else the flow's own message ("timed out after
N s", "exit status N", "no TEST PASSED line" or "build failed"). A time-out records the flow's
message alone.

The summary reports every listed run and counts a run without a result as failed. A row of
dv/known_issues.txt reads "test | pattern | reason", and the pattern is an extended regular
expression. A failed run is a known issue only when every one of its failures matches the pattern
of a row of its test. Any other failure of a listed test is unexpected, as is a row whose pattern
is empty or does not parse. The summary fails if any run failed unexpectedly. The slot command runs
a command that needs as much memory as a front end, such as elaboration, in a front-end slot.

Environment: BUILD_DIR (absolute, default ./build), SRC_ROOT (tree holding rtl/ and dv/, default
the current directory), LIST (tests or regress, default tests), SEEDS (default "1 2"), TEST_TIMEOUT
(default 7200), VERILATOR_JOBS (default 1), OPT_FAST (C++ optimization of the model of tb_top,
default -O2), UNIT_OPT_FAST (the same for every other top, default -O0), OUTPUT_GROUPS (C++ files
of a build, default 32), CCACHE_DIR (default BUILD_DIR/ccache), SKIP_TESTS (names of tests to
report as skipped), LOCK_DIR (front-end slot locks, shared by builds that share a machine, default
BUILD_DIR/locks), FRONT_END_SLOTS (front ends at once, default one per 8 GiB) and RUN_ARGS
(plusargs added to every run, for example +placement=local).

The build of the tests named in dv/coverage.list takes line and branch coverage, and so does every
other build with the same key. Each run of such a build writes its coverage data to
BUILD_DIR/coverage/NAME.SEED.dat (coverage-regress with LIST=regress).
USAGE
  exit 2
}

root=$(pwd)
src_root=${SRC_ROOT:-$root}
build_dir=${BUILD_DIR:-$root/build}
timeout_seconds=${TEST_TIMEOUT:-7200}
jobs=${VERILATOR_JOBS:-1}
list=${LIST:-tests}
opt_fast=${OPT_FAST:--O2}
unit_opt_fast=${UNIT_OPT_FAST:--O0}
groups=${OUTPUT_GROUPS:-32}
export CCACHE_DIR=${CCACHE_DIR:-$build_dir/ccache}
results_dir=$build_dir/results
coverage_dir=$build_dir/coverage
if [[ $list != tests ]]; then
  results_dir=$build_dir/results-$list
  coverage_dir=$build_dir/coverage-$list
fi

trim() {
  sed -e 's/^[[:space:]]*//' -e 's/[[:space:]]*$//'
}

# name | file list | top | build options | run options | seeds
test_table() {
  local unit
  if [[ $list == regress ]]; then
    sed -e 's/#.*//' "$root/dv/regress.list" | awk -F'|' 'NF >= 3'
    return
  fi
  if [[ -f $root/dv/tests.list ]]; then
    sed -e 's/#.*//' "$root/dv/tests.list" | awk -F'|' 'NF >= 3'
  fi
  for unit in "$root"/dv/unit/*/tb.f; do
    [[ -e $unit ]] || continue
    unit=$(basename "$(dirname "$unit")")
    printf '%s|dv/unit/%s/tb.f|tb_%s||\n' "$unit" "$unit" "$unit"
  done
}

field() {
  test_table | awk -F'|' -v name="$1" -v column="$2" '
    { gsub(/^[ \t]+|[ \t]+$/, "", $1) }
    $1 == name { print $column; found = 1; exit }
    END { if (!found) exit 1 }' | trim
}

build_key() {
  local top
  top=$(field "$1" 3) || return 1
  printf '%s.%s' "$top" "$(printf '%s|%s|%s' "$(field "$1" 2)" "$top" "$(field "$1" 4)" |
    md5sum | cut -c1-8)"
}

# the keys of the builds that take coverage, from the tests of dv/coverage.list in dv/tests.list
coverage_keys() {
  local names
  names=" $(sed -e 's/#.*//' "$root/dv/coverage.list" | tr '\n' ' ') "
  (list=tests && test_table) | while IFS='|' read -r name file_list top options _; do
    [[ $names == *" $(trim <<<"$name") "* ]] || continue
    top=$(trim <<<"$top")
    printf '%s.%s\n' "$top" "$(printf '%s|%s|%s' "$(trim <<<"$file_list")" "$top" \
      "$(trim <<<"$options")" | md5sum | cut -c1-8)"
  done | sort -u
}

# NAME SEED LINE [FAILURE...]: the result line, then one "failure:" line per failure in order
result() {
  local file=$results_dir/$1.$2
  mkdir -p "$results_dir"
  printf '%s\n' "$3" >"$file"
  shift 3
  for failure in "$@"; do
    printf 'failure: %s\n' "$failure" >>"$file"
  done
}

# The testbench's ERROR lines without their cycle and the word ERROR, or when there is none the
# simulator's first %Error or %Fatal line without its time, such as a failed RTL assertion. The
# line "Verilog $stop" only follows another failure.
log_failures() {
  awk '
    /^(\[[0-9]+\] )?ERROR/ { sub(/^(\[[0-9]+\] )?ERROR:? */, ""); print; testbench = 1; next }
    /^(\[[0-9]+\] )?%(Error|Fatal)/ && !/Verilog \$stop$/ && simulator == "" {
      simulator = $0
      sub(/^\[[0-9]+\] /, "", simulator)
    }
    END { if (!testbench && simulator != "") print simulator }' "$1"
}

# A top-level front end holds about 4 GiB, so one runs per 8 GiB of memory. A build that waits
# here keeps its make job, so the limit follows memory alone. Unit testbenches are small and
# never wait.
front_end_slot() {
  local slots slot
  local lock_dir=${LOCK_DIR:-$build_dir/locks}
  slots=${FRONT_END_SLOTS:-$(awk '/^MemTotal:/ { print int($2 / 8388608) }' /proc/meminfo)}
  [[ $slots -ge 1 ]] || slots=1
  mkdir -p "$lock_dir"
  while true; do
    for ((slot = 0; slot < slots; slot++)); do
      exec 9>"$lock_dir/front-end.$slot"
      if flock -n 9; then
        return
      fi
    done
    sleep 1
  done
}

case ${1:-} in
  list)
    test_table | awk -F'|' '{ gsub(/^[ \t]+|[ \t]+$/, "", $1); print $1 }'
    ;;

  plan)
    # one word per test for make: name=key=seed,seed
    test_table | while IFS='|' read -r name file_list top options _ seeds _; do
      name=$(trim <<<"$name")
      top=$(trim <<<"$top")
      seeds=$(trim <<<"$seeds")
      key=$(printf '%s|%s|%s' "$(trim <<<"$file_list")" "$top" "$(trim <<<"$options")" |
        md5sum | cut -c1-8)
      seeds=${seeds:-${SEEDS:-1 2}}
      echo "$name=$top.$key=${seeds// /,}"
    done
    ;;

  key)
    [[ $# -eq 2 ]] || usage
    key=$(build_key "$2")
    echo "$key"
    ;;

  seeds)
    [[ $# -eq 2 ]] || usage
    seeds=$(field "$2" 6 || true)
    echo "${seeds:-${SEEDS:-1 2}}"
    ;;

  build)
    [[ $# -eq 2 ]] || usage
    key=$2
    dir=$build_dir/tests/$key
    rm -rf "$dir"
    mkdir -p "$dir"
    name=
    for candidate in $("$0" list); do
      if [[ $(build_key "$candidate") == "$key" ]]; then
        name=$candidate
        break
      fi
    done
    if [[ -z $name ]]; then
      echo "no test has build key $key" >"$dir/build.log"
      exit 0
    fi
    file_list=$(field "$name" 2)
    top=$(field "$name" 3)
    options=$(field "$name" 4)
    if coverage_keys | grep -qx "$key"; then
      options="$options --coverage-line"
      touch "$dir/coverage"
    fi
    echo "build $key"
    status=0
    if [[ $top == tb_top ]]; then
      front_end_slot
    fi
    started=$SECONDS
    # the CPU time of each step, its children included
    TIMEFORMAT='%U %S'
    # Each compile loads the precompiled header of the whole model, so the C++ files are joined
    # into a fixed number of groups, enough for every core and small enough for the cache.
    # shellcheck disable=SC2086
    { time { (cd "$src_root" && verilator --cc --exe --main --timing --assert -Wno-fatal \
      --x-initial unique --x-assign unique --output-groups "$groups" -f "$file_list" \
      --top-module "$top" -Mdir "$dir" $options) >"$dir/build.log" 2>&1; }; } \
      2>"$dir/front_end.time" || status=$?
    exec 9>&-
    front_end_seconds=$((SECONDS - started))
    echo "0 0" >"$dir/compile.time"
    if [[ $status -eq 0 ]]; then
      # A unit testbench runs for seconds, while each of its mutants compiles most of the model
      # again, so its C++ is compiled at UNIT_OPT_FAST, by default without optimization.
      [[ $top == tb_top ]] || opt_fast=$unit_opt_fast
      compile=(-C "$dir" -f "V$top.mk" "OPT_FAST=$opt_fast" "V$top")
      [[ ${MAKEFLAGS:-} == *jobserver-auth* ]] || compile+=(-j "$jobs")
      command -v ccache >/dev/null && compile+=(OBJCACHE=ccache)
      { time make "${compile[@]}" >>"$dir/build.log" 2>&1; } 2>"$dir/compile.time" || status=$?
    fi
    cpu_seconds() {
      awk '{ printf "%.0f", $1 + $2 }' "$1"
    }
    echo "front end $front_end_seconds s ($(cpu_seconds "$dir/front_end.time") s CPU)," \
      "C++ $((SECONDS - started - front_end_seconds)) s ($(cpu_seconds "$dir/compile.time") s CPU)" |
      tee -a "$dir/build.log"
    rm -f "$dir/front_end.time" "$dir/compile.time"
    if [[ $status -eq 0 ]]; then
      echo "$top" >"$dir/build.ok"
    fi
    ;;

  run)
    [[ $# -eq 3 ]] || usage
    name=$2
    seed=$3
    dir=$build_dir/tests/$(build_key "$name" || echo unknown)
    log=$dir/run.$name.$seed.log
    rm -f "$results_dir/$name.$seed"
    if [[ " ${SKIP_TESTS:-} " == *" $name "* ]]; then
      result "$name" "$seed" "SKIP $name seed=$seed: named in SKIP_TESTS"
      exit 0
    fi
    if [[ ! -f $dir/build.ok ]]; then
      result "$name" "$seed" "FAIL $name seed=$seed: build failed, see $dir/build.log" \
        "build failed"
      exit 0
    fi
    top=$(cat "$dir/build.ok")
    options="$(field "$name" 5) ${RUN_ARGS:-}"
    # an instrumented model would otherwise write coverage.dat into the working folder
    if [[ -f $dir/coverage ]]; then
      mkdir -p "$coverage_dir"
      rm -f "$coverage_dir/$name.$seed.dat"
      options="$options +verilator+coverage+file+$coverage_dir/$name.$seed.dat"
    fi
    status=0
    # the testbench prints the cycles it simulated, and bash times the run in CPU seconds
    TIMEFORMAT='%U %S %R'
    # The testbench stops at its next cycle on SIGTERM and prints it. KILL follows for a model
    # that no longer reaches a cycle.
    # shellcheck disable=SC2086
    { time { (cd "$src_root" && timeout -k 60 "$timeout_seconds" "$dir/V$top" \
      +verilator+rand+reset+2 +verilator+seed+"$seed" +seed="$seed" $options) >"$log" 2>&1; }; } \
      2>"$log.time" || status=$?
    read -r user_seconds system_seconds wall_seconds <"$log.time" || true
    cycles=$(sed -n 's/^simulated \([0-9]*\) cycles$/\1/p' "$log" | tail -n 1)
    stopped=$(sed -n 's/^stopped at cycle \([0-9]*\), seed [0-9]*$/\1/p' "$log" | tail -n 1)
    at=
    if [[ -n $stopped ]]; then
      at=" at cycle $stopped"
      cycles=${cycles:-$stopped}
    fi
    speed=
    if [[ -z $cycles && -n $wall_seconds ]]; then
      speed=$(awk -v user="$user_seconds" -v sys="$system_seconds" -v wall="$wall_seconds" \
        'BEGIN { printf "%.1f s CPU (%.1f s wall)", user + sys, wall }')
    elif [[ -n $cycles && -n $wall_seconds ]]; then
      speed=$(awk -v cycles="$cycles" -v user="$user_seconds" -v sys="$system_seconds" \
        -v wall="$wall_seconds" 'BEGIN {
          cpu = user + sys
          rate = (cpu > 0) ? cycles / cpu : 0
          printf "%d cycles in %.1f s CPU (%.1f s wall), %.0f cycles/s", cycles, cpu, wall, rate
        }')
    fi
    rm -f "$log.time"
    if [[ -n $speed ]]; then
      echo "speed $speed" >>"$log"
    fi
    # A failing run is matched against dv/known_issues.txt by its ERROR lines, or by the flow's
    # own message when it printed none. A time-out is always the flow's, because the testbench
    # fails on the signal that ends it.
    failures=()
    if [[ $status -ne 124 ]]; then
      mapfile -t failures < <(log_failures "$log")
    fi
    if [[ $status -eq 124 ]]; then
      result "$name" "$seed" "FAIL $name seed=$seed: timed out after ${timeout_seconds} s$at" \
        "timed out after ${timeout_seconds} s"
    elif [[ $status -ne 0 ]]; then
      [[ ${#failures[@]} -gt 0 ]] || failures=("exit status $status")
      result "$name" "$seed" "FAIL $name seed=$seed: exit status $status$at, see $log" \
        "${failures[@]}"
    elif ! grep -qx 'TEST PASSED' "$log"; then
      [[ ${#failures[@]} -gt 0 ]] || failures=("no TEST PASSED line")
      result "$name" "$seed" \
        "FAIL $name seed=$seed: no TEST PASSED line${cycles:+ after $cycles cycles}, see $log" \
        "${failures[@]}"
    else
      result "$name" "$seed" "PASS $name seed=$seed"
    fi
    outcome=$(head -n 1 "$results_dir/$name.$seed")
    echo "run $name seed=$seed: ${outcome%% *}$at${speed:+, $speed}"
    ;;

  summary)
    passed=0
    failed=0
    skipped=0
    known=0
    unexpected=0

    # rows of dv/known_issues.txt as "test | pattern | reason", where the pattern is everything
    # between the first and the last bar, so that it can hold a bar of its own
    row_names=()
    row_patterns=()
    row_reasons=()
    list_file=$root/dv/known_issues.txt
    if [[ -f $list_file ]]; then
      number=0
      while IFS= read -r row || [[ -n $row ]]; do
        number=$((number + 1))
        [[ -z $(trim <<<"$row") || $(trim <<<"$row") == \#* ]] && continue
        if [[ $row != *"|"*"|"* ]]; then
          echo "dv/known_issues.txt line $number: not \"test | pattern | reason\""
          unexpected=$((unexpected + 1))
          continue
        fi
        name=$(trim <<<"${row%%|*}")
        rest=${row#*|}
        pattern=$(trim <<<"${rest%|*}")
        reason=$(trim <<<"${rest##*|}")
        parsed=0
        [[ '' =~ $pattern ]] || parsed=$?
        if [[ -z $pattern ]]; then
          echo "dv/known_issues.txt line $number: empty pattern for $name"
          unexpected=$((unexpected + 1))
        elif [[ $parsed -eq 2 ]]; then
          echo "dv/known_issues.txt line $number: pattern for $name does not parse"
          unexpected=$((unexpected + 1))
        else
          row_names+=("$name")
          row_patterns+=("$pattern")
          row_reasons+=("$reason")
        fi
      done <"$list_file"
    fi

    # the first row of the test whose pattern matches the text, or nothing
    matching_row() {
      local index
      for index in "${!row_names[@]}"; do
        if [[ ${row_names[index]} == "$1" && $2 =~ ${row_patterns[index]} ]]; then
          echo "$index"
          return
        fi
      done
    }

    listed() {
      local row
      for row in "${row_names[@]}"; do
        [[ $row == "$1" ]] && return 0
      done
      return 1
    }

    runs=0
    for test_name in ${TESTS:-$("$0" list)}; do
      for seed in $("$0" seeds "$test_name"); do
        runs=$((runs + 1))
        line="FAIL $test_name seed=$seed: no result"
        failures=("no result")
        if [[ -f $results_dir/$test_name.$seed ]]; then
          line=$(head -n 1 "$results_dir/$test_name.$seed")
          mapfile -t failures < <(sed -n 's/^failure: //p' "$results_dir/$test_name.$seed")
          [[ ${#failures[@]} -gt 0 ]] || failures=("${line#*: }")
        fi
        read -r status name _ <<<"$line"
        case $status in
          PASS)
            passed=$((passed + 1))
            if listed "$name"; then
              echo "$line (listed as a known issue, now passes)"
            else
              echo "$line"
            fi
            ;;
          SKIP)
            skipped=$((skipped + 1))
            echo "$line"
            ;;
          *)
            failed=$((failed + 1))
            if ! listed "$name"; then
              unexpected=$((unexpected + 1))
              echo "$line"
              continue
            fi
            # known only when a row of the test expects each failure of the run
            first_row=
            other=
            for failure in "${failures[@]}"; do
              row=$(matching_row "$name" "$failure")
              if [[ -z $row ]]; then
                other=$failure
                break
              fi
              first_row=${first_row:-$row}
            done
            if [[ -z $other ]]; then
              known=$((known + 1))
              echo "$line (known issue: ${row_reasons[first_row]})"
            else
              unexpected=$((unexpected + 1))
              echo "$line (listed as a known issue, but no row expects: $other)"
            fi
            ;;
        esac
      done
    done
    [[ $runs -gt 0 ]] || { echo "no test is listed"; unexpected=1; }
    [[ $known -gt 0 ]] && echo "$known of the failures are known issues"
    if [[ $skipped -gt 0 ]]; then
      echo "$passed passed, $failed failed, $skipped skipped"
    else
      echo "$passed passed, $failed failed"
    fi
    [[ $unexpected -eq 0 ]]
    ;;

  slot)
    [[ $# -ge 2 ]] || usage
    shift
    front_end_slot
    "$@"
    ;;

  *)
    usage
    ;;
esac
