#!/usr/bin/env bash
# usage: syn/report.sh BUILD_DIR UNIT...
set -euo pipefail

dir=$1
shift
number='-?[0-9]+(\.[0-9]+)?'

printf '%-14s %8s %7s %12s %10s %12s\n' unit cells macros "area (um2)" "slack (ps)" "tns (ps)"
for unit in "$@"; do
  summary=$dir/$unit.summary
  [[ -s $summary ]] || { echo "error: no summary for $unit" >&2; exit 1; }
  paths=0
  while read -r line; do
    if [[ $line =~ ^unit\ $unit\ cells\ ([0-9]+)\ macros\ ([0-9]+)\ area\ ($number)\ slack\ ($number)\ tns\ ($number)$ ]]; then
      printf '%-14s %8s %7s %12s %10s %12s\n' "$unit" "${BASH_REMATCH[1]}" "${BASH_REMATCH[2]}" \
        "${BASH_REMATCH[3]}" "${BASH_REMATCH[5]}" "${BASH_REMATCH[7]}"
    elif [[ $line =~ ^path\ $unit\ $number\ [^\ ]+\ [^\ ]+$ ]]; then
      paths=$((paths + 1))
    else
      echo "error: unparsed line in $summary: $line" >&2
      exit 1
    fi
  done < "$summary"
  [[ $(grep -c "^unit " "$summary") == 1 && $paths -ge 1 ]] || {
    echo "error: $summary lacks its unit line or paths" >&2
    exit 1
  }
done

for unit in "$@"; do
  echo
  echo "ten worst setup paths of $unit (slack in ps, start, end)"
  grep "^path " "$dir/$unit.summary" | sort -g -k3 | head -10 |
    awk '{ printf "%10s  %s -> %s\n", $3, $4, $5 }'
done
