#!/usr/bin/env bash
# Draw one-line RTL faults and append them to the mutant table.
# Usage: draw.sh COUNT SEED UNIT... (control units are plan, report, out and host)
set -euo pipefail
cd "$(dirname "$0")/../.."

count=$1
seed=$2
shift 2
table=dv/mutants/table.tsv
control_units=" plan report out host "

random_source() {
  openssl enc -aes-256-ctr -pass "pass:$1" -nosalt </dev/zero 2>/dev/null
}

# CANDIDATE LINES
# A file without candidates must not end the list under pipefail.
# A candidate holds an operator from the fixed list and is not a comment, declaration or assertion.
candidates() {
  for unit in "$@"; do
    for file in rtl/"$unit"/*.sv; do
      case "$file" in *_checker.sv) continue ;; esac
      grep -nE '(==|!=|&&|\|\||[^<>=!]<[^<=]|[^<>=-]>[^>=]|>=| \+ | - |1'"'"'b[01]|[^<>=!]= *!)' "$file" |
        grep -vE '^[0-9]+: *(//|localparam|parameter|input|output|logic|typedef|assert|assume|cover|`)' |
        sed "s|^|$unit $file:|" || true
    done
  done
}

control=()
datapath=()
for unit in "$@"; do
  if [[ "$control_units" == *" $unit "* ]]; then control+=("$unit"); else datapath+=("$unit"); fi
done

half=$((count / 2))
{
  [ ${#control[@]} -gt 0 ] && candidates "${control[@]}" | shuf -n "$half" --random-source=<(random_source "$seed-control")
  [ ${#datapath[@]} -gt 0 ] && candidates "${datapath[@]}" | shuf -n "$((count - half))" --random-source=<(random_source "$seed-datapath")
} | python3 dv/mutants/pick.py >>"$table"
