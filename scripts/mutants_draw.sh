#!/usr/bin/env bash
set -euo pipefail

usage() {
  cat <<'USAGE'
usage: scripts/mutants_draw.sh -u UNIT -t TEST -c control|datapath [-n COUNT] [-s SEED] FILE...

Draws COUNT lines (default 1) with shuf from the given RTL files and applies one fault from a
fixed list of operators to each, then appends the rows to dv/mutants.tsv with the next free ids.
TEST is the test expected to kill the mutants (a name that scripts/sim.sh list prints), and the
class says whether the drawn lines are control or datapath logic, so draw the two classes in
separate calls. Comment, assertion and declaration-only lines are never drawn, nor a line that
already has a row. Commit the new rows before running them with scripts/mutants_run.sh.

Operators, tried in random order until one applies to the line:
  eq-ne      swap == and !=          and-or     swap && and ||
  bit-and-or swap & and |            invert     negate an if condition
  constant   add one to a number     reset      swap '0 and '1, or 1'b0 and 1'b1
  drop-term  keep the left operand of a binary && || & | ^
  plus-minus swap + and -
USAGE
  exit 2
}

unit=
test_name=
class=
count=1
seed=
while getopts "u:t:c:n:s:h" option; do
  case $option in
    u) unit=$OPTARG ;;
    t) test_name=$OPTARG ;;
    c) class=$OPTARG ;;
    n) count=$OPTARG ;;
    s) seed=$OPTARG ;;
    *) usage ;;
  esac
done
shift $((OPTIND - 1))
[[ -n $unit && -n $test_name && $# -gt 0 ]] || usage
[[ $class == control || $class == datapath ]] || usage

# an & in a replacement must stay literal (bash 5.2 would insert the matched text)
shopt -u patsub_replacement 2>/dev/null || true

table=dv/mutants.tsv
if [[ ! -f $table ]]; then
  {
    echo "# Deliberate test bugs. Each row is applied to a copy of rtl/ and the named test must fail."
    printf 'id\tunit\tfile\tline\told\tnew\tclass\ttest\n'
  } >"$table"
fi

random_source() {
  if [[ -n $seed ]]; then
    shuf --random-source=<(yes "$seed") "$@"
  else
    shuf "$@"
  fi
}

# one operator on the first place it applies, or nothing
mutate() {
  local text=$1 operator=$2
  case $operator in
    eq-ne)
      if [[ $text == *"=="* ]]; then printf '%s' "${text/==/!=}"
      elif [[ $text == *"!="* ]]; then printf '%s' "${text/!=/==}"; fi ;;
    and-or)
      if [[ $text == *"&&"* ]]; then printf '%s' "${text/&&/||}"
      elif [[ $text == *"||"* ]]; then printf '%s' "${text/||/&&}"; fi ;;
    bit-and-or)
      if [[ $text == *" & "* ]]; then printf '%s' "${text/ & / | }"
      elif [[ $text == *" | "* ]]; then printf '%s' "${text/ | / & }"; fi ;;
    invert)
      sed -nE 's/^(.*)\bif \((.*)\) begin$/\1if (!(\2)) begin/p' <<<"$text" ;;
    constant)
      perl -ne 'print if s/(?<![\w\x27.])(\d+)(?![\w\x27.])/$1 + 1/e' <<<"$text" ;;
    reset)
      if [[ $text == *"'0"* ]]; then printf '%s' "${text/\'0/\'1}"
      elif [[ $text == *"'1"* ]]; then printf '%s' "${text/\'1/\'0}"
      elif [[ $text == *"1'b0"* ]]; then printf '%s' "${text/1\'b0/1\'b1}"
      elif [[ $text == *"1'b1"* ]]; then printf '%s' "${text/1\'b1/1\'b0}"; fi ;;
    drop-term)
      perl -ne 'print if s/([\w.\[\]]+) (?:&&|\|\||&|\||\^) [\w.\[\]]+(?![\w\x27(])/$1/' <<<"$text" ;;
    plus-minus)
      if [[ $text == *" + "* ]]; then printf '%s' "${text/ + / - }"
      elif [[ $text == *" - "* ]]; then printf '%s' "${text/ - / + }"; fi ;;
  esac
}

operators=(eq-ne and-or bit-and-or invert constant reset drop-term plus-minus)
next_id=$(awk -F'\t' '$1 ~ /^[0-9]+$/ { if ($1 > max) max = $1 } END { print max + 1 }' "$table")
drawn=0

while IFS=: read -r file line text; do
  [[ $drawn -ge $count ]] && break
  trimmed=$(sed -e 's/^[[:space:]]*//' -e 's/[[:space:]]*$//' <<<"$text")
  case $trimmed in
    "" | //* | \`* | import* | module* | input* | output* | parameter* | localparam* | typedef* | \
      end* | else | begin) continue ;;
  esac
  if grep -qE '^[A-Za-z_][A-Za-z0-9_:]*( +\[[^]]*\])* +[A-Za-z_][A-Za-z0-9_]*(\[[^]]*\])*;$' \
    <<<"$trimmed"; then
    continue
  fi
  if awk -F'\t' -v file="$file" -v line="$line" '$3 == file && $4 == line { found = 1 }
    END { exit !found }' "$table"; then
    continue
  fi
  for operator in $(printf '%s\n' "${operators[@]}" | random_source); do
    mutated=$(mutate "$trimmed" "$operator")
    if [[ -n $mutated && $mutated != "$trimmed" ]]; then
      printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next_id" "$unit" "$file" "$line" "$trimmed" \
        "$mutated" "$class" "$test_name" | tee -a "$table"
      next_id=$((next_id + 1))
      drawn=$((drawn + 1))
      break
    fi
  done
done < <(grep -n '' "$@" /dev/null | grep -v ':[0-9]*:$' | random_source)

if [[ $drawn -lt $count ]]; then
  echo "only $drawn of $count lines could be mutated" >&2
  exit 1
fi
