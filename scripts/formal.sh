#!/usr/bin/env bash
set -euo pipefail

usage() {
  cat <<'USAGE'
usage: scripts/formal.sh list
       scripts/formal.sh prove NAME
       scripts/formal.sh summary NAME...
       scripts/formal.sh faults
       scripts/formal.sh fault ID

Runs the SymbiYosys proofs of dv/formal/NAME.sby from the repository root. A proof passes only
if sby reports PASS. A failure, an undecided proof, an error or a missing tool fails it. Each
proof writes one line with its name, engine, depth ("unbounded" for a proof in prove mode, by
PDR or by induction), result and wall seconds, and the summary prints these lines and fails unless every proof
passed.

The fault commands apply one row of dv/formal/faults.tsv (a deliberate test bug, never part of
the product) to a copy of rtl/ and run the row's proof and simulation test on the copy. The row's
old text must occur on exactly one line of its file. The fault is caught when the proof fails and
the simulation test does not print TEST PASSED.

Environment: BUILD_DIR (absolute, default ./build).
USAGE
  exit 2
}

root=$(pwd)
build_dir=${BUILD_DIR:-$root/build}
formal_dir=$build_dir/formal

# the first engine line and the depth option of a proof
engine_of() {
  awk '/^\[/ { section = $0; next } section == "[engines]" && NF { print; exit }' "$1"
}

depth_of() {
  awk '/^\[/ { section = $0; next } section == "[options]" && $1 == "depth" { print $2; exit }' "$1"
}

mode_of() {
  awk '/^\[/ { section = $0; next } section == "[options]" && $1 == "mode" { print $2; exit }' "$1"
}

# run proof NAME from the tree SOURCE into DIR, and write its result line to DIR.result
prove() {
  local name=$1 source=$2 dir=$3 sby_file engine depth result tool started
  sby_file=$source/dv/formal/$name.sby
  engine=$(engine_of "$sby_file")
  depth=$(depth_of "$sby_file")
  # the depth of a proof by induction is its induction length, and the proof is unbounded
  [[ $(mode_of "$sby_file") == prove ]] && depth=
  depth=${depth:-unbounded}
  result=ERROR
  started=$SECONDS
  tools=(sby yosys)
  case $engine in
    abc*) tools+=(yosys-abc) ;;
    smtbmc*yices*) tools+=(yices-smt2) ;;
    smtbmc*bitwuzla*) tools+=(bitwuzla) ;;
    smtbmc*boolector*) tools+=(boolector) ;;
    smtbmc*) tools+=(yices-smt2) ;;
  esac
  rm -rf "$dir"
  missing=
  for tool in "${tools[@]}"; do
    command -v "$tool" >/dev/null || missing="$missing $tool"
  done
  if [[ -n $missing ]]; then
    echo "missing on PATH:$missing" >"$dir.log"
  else
    (cd "$source/dv/formal" && sby -f -d "$dir" "$name.sby") >"$dir.log" 2>&1 || true
    if [[ -f $dir/status ]]; then
      result=$(cut -d' ' -f1 "$dir/status")
    fi
  fi
  printf '%-24s %-16s %-10s %-8s %4d s\n' "$name" "${engine// /-}" "$depth" "$result" \
    $((SECONDS - started)) >"$dir.result"
}

rows() {
  awk -F'\t' 'NR > 1 && $0 !~ /^#/ && NF >= 6' "$root/dv/formal/faults.tsv"
}

case ${1:-} in
  list)
    for file in "$root"/dv/formal/*.sby; do
      basename "$file" .sby
    done
    ;;

  prove)
    [[ $# -eq 2 ]] || usage
    mkdir -p "$formal_dir"
    prove "$2" "$root" "$formal_dir/$2"
    cat "$formal_dir/$2.result"
    ;;

  summary)
    shift
    status=0
    for name in "$@"; do
      if [[ -f $formal_dir/$name.result ]]; then
        line=$(cat "$formal_dir/$name.result")
      else
        line="$name no result"
      fi
      echo "$line"
      read -r _ _ _ result _ <<<"$line"
      [[ $result == PASS ]] || status=1
    done
    [[ $status -eq 0 ]] && echo "$# proofs passed" || echo "a proof did not pass"
    exit $status
    ;;

  faults)
    status=0
    for id in $(rows | cut -f1); do
      "$0" fault "$id" || status=1
    done
    exit $status
    ;;

  fault)
    [[ $# -eq 2 ]] || usage
    id=$2
    IFS=$'\t' read -r _ name test_name file old new < <(rows | awk -F'\t' -v id="$id" '$1 == id')
    [[ -n ${name:-} ]] || { echo "fault $id: no such row"; exit 1; }
    work=$formal_dir/faults/$id
    rm -rf "$work"
    mkdir -p "$work/dv"
    cp -r "$root/rtl" "$work/rtl"
    cp -r "$root/dv/formal" "$work/dv/formal"
    cp "$root/dv/tests.list" "$work/dv/tests.list"
    lines=$(grep -nF -- "$old" "$work/$file" | cut -d: -f1)
    if [[ $(wc -w <<<"$lines") -ne 1 ]]; then
      echo "fault $id: the old text is not on exactly one line of $file"
      exit 1
    fi
    OLD_TEXT=$old NEW_TEXT=$new perl -i -pe \
      "s/\\Q\$ENV{OLD_TEXT}\\E/\$ENV{NEW_TEXT}/ if \$. == $lines" "$work/$file"
    prove "$name" "$work" "$work/$name"
    read -r _ _ _ proof _ <"$work/$name.result"
    key=$(cd "$work" && "$root/scripts/sim.sh" key "$test_name")
    (cd "$work" && BUILD_DIR=$work/build SRC_ROOT=$work "$root/scripts/sim.sh" build "$key" &&
      BUILD_DIR=$work/build SRC_ROOT=$work "$root/scripts/sim.sh" run "$test_name" 1) \
      >"$work/sim.log" 2>&1 || true
    simulation=FAIL
    grep -q "^run $test_name seed=1: PASS" "$work/sim.log" && simulation=PASS
    verdict=caught
    [[ $proof == FAIL && $simulation == FAIL ]] || verdict=missed
    echo "fault $id $file:$lines: proof $name $proof, test $test_name $simulation, $verdict"
    [[ $verdict == caught ]]
    ;;

  *)
    usage
    ;;
esac
