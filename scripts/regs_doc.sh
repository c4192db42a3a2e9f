#!/usr/bin/env bash
set -euo pipefail

usage() {
  cat <<'USAGE'
usage: scripts/regs_doc.sh facts CHAPTER
       scripts/regs_doc.sh check CHAPTER FACTS

The facts command reads the list tables of the Registers chapter and prints one line per offset,
reset value, field, interrupt bit, error kind and counter, in the form that sw/cm_l2_regs_gen.sv
prints with +doc=. The check command compares the chapter with such a file of facts from the
register package. It fails on a fact of the package that the chapter lacks or gives otherwise, on
a table row of the chapter that the package does not have, on a table it cannot parse and on an
empty side. A reset value is compared only for the registers whose reset the package holds (ID,
VERSION, MIGRATION, RATE, PLACEMENT, IRQ_ENABLE), and the Access column and the descriptions are
not compared.
USAGE
  exit 2
}

facts() {
  awk '
    function trim(text) {
      gsub(/^[ \t]+|[ \t]+$/, "", text)
      gsub(/``/, "", text)
      return text
    }
    function flush_table(    row, kind, name) {
      if (rows == 0) return
      kind = cell[1, 1]
      if (kind != "Offset" && kind != "Field" && kind != "Bit" && kind != "k" && kind != "n") {
        printf "unparsed table with header %s in section %s\n", kind, section > "/dev/stderr"
        bad = 1
      }
      for (row = 2; row <= rows; row++) {
        if (kind == "Offset") {
          print "register " cell[row, 2] " " cell[row, 1]
          print "reset " cell[row, 2] " " cell[row, 4]
        } else if (kind == "Field") {
          name = cell[row, 1]
          if (name !~ /\./) name = prefix[section] "." name
          print "field " name " " cell[row, 2]
        } else if (kind == "Bit") {
          print "irq " cell[row, 1] " " cell[row, 2]
        } else if (kind == "k") {
          print "error " cell[row, 1] " " cell[row, 2]
        } else if (kind == "n") {
          print "counter " cell[row, 1] " " cell[row, 2]
        }
      }
      rows = 0
      delete cell
    }
    BEGIN { prefix["Error injection"] = "INJECT" }
    /^-+$/ && previous != "" { section = previous }
    /^\.\. list-table::/ { flush_table(); in_table = 1; next }
    in_table && /^   \* - / { rows++; cells = 1; cell[rows, 1] = trim(substr($0, 7)); next }
    in_table && /^     - / { cells++; cell[rows, cells] = trim(substr($0, 8)); next }
    in_table && /^[^ ]/ { flush_table(); in_table = 0 }
    { previous = $0 }
    END {
      flush_table()
      exit bad
    }' "$1"
}

case ${1:-} in
  facts)
    [[ $# -eq 2 ]] || usage
    facts "$2"
    ;;

  check)
    [[ $# -eq 3 ]] || usage
    chapter=$(facts "$2" | sort -u)
    package=$(sort -u "$3")
    [[ -n $chapter ]] || { echo "no register table found in $2"; exit 1; }
    [[ -n $package ]] || { echo "no register facts in $3"; exit 1; }
    with_reset=$(awk '$1 == "reset" { print $2 }' <<<"$package")
    missing=$(comm -23 <(echo "$package") <(echo "$chapter"))
    extra=$(comm -13 <(echo "$package") <(echo "$chapter") |
      awk -v names="$with_reset" '
        BEGIN { split(names, list, "\n"); for (i in list) held[list[i]] = 1 }
        $1 != "reset" || ($2 in held)')
    status=0
    if [[ -n $missing ]]; then
      echo "$2 lacks or differs from cm_reg_pkg:"
      sed 's/^/  /' <<<"$missing"
      status=1
    fi
    if [[ -n $extra ]]; then
      echo "$2 gives what cm_reg_pkg does not:"
      sed 's/^/  /' <<<"$extra"
      status=1
    fi
    exit $status
    ;;

  *)
    usage
    ;;
esac
