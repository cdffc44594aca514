#!/usr/bin/env bash
# Draw one-line RTL faults and append them to the mutant table.
# Usage: draw.sh COUNT SEED UNIT... (control units are plan, report, out and host)
# With SINCE=REV in the environment only lines added or changed since REV are candidates,
# and with MATCH=REGEX only lines that also match REGEX (for example the lines of one table).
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
        since_filter "$file" |
        { grep -E -- "${MATCH:-.}" || true; } |
        sed "s|^|$unit $file:|" || true
    done
  done
}

# Keeps the grep lines whose number lies in a hunk that git diff shows as added since SINCE.
since_filter() {
  if [ -z "${SINCE:-}" ]; then
    cat
    return
  fi
  awk -F: -v added="$(git diff -U0 "$SINCE" -- "$1" |
    sed -nE 's/^@@ [^+]*\+([0-9]+)(,([0-9]+))? @@.*/\1 \3/p' |
    awk '{ n = ($2 == "") ? 1 : $2; for (i = 0; i < n; i++) printf "%d ", $1 + i }')" '
    BEGIN { n = split(added, list, " "); for (i = 1; i <= n; i++) keep[list[i]] = 1 }
    $1 in keep'
}

# LINES ALREADY DRAWN
# A row names its line by file and text, so a candidate whose text a row of the table already
# holds in that file is left out, and so is a second line of one file with the same text.
not_drawn() {
  awk -v table="$table" '
    BEGIN {
      while ((getline row < table) > 0) {
        if (row ~ /^#/) continue
        split(row, field, "\t")
        taken[field[2] "\t" field[4]] = 1
      }
    }
    {
      rest = substr($0, index($0, " ") + 1)
      file = substr(rest, 1, index(rest, ":") - 1)
      rest = substr(rest, index(rest, ":") + 1)
      text = substr(rest, index(rest, ":") + 1)
      gsub(/^[ \t\r]+|[ \t\r]+$/, "", text)
      if (!((file "\t" text) in taken)) {
        taken[file "\t" text] = 1
        print
      }
    }'
}

control=()
datapath=()
for unit in "$@"; do
  if [[ "$control_units" == *" $unit "* ]]; then control+=("$unit"); else datapath+=("$unit"); fi
done

# A draw from one class alone takes the whole count from it.
half=$((count / 2))
[ ${#control[@]} -eq 0 ] && half=0
[ ${#datapath[@]} -eq 0 ] && half=$count
{
  if [ ${#control[@]} -gt 0 ]; then
    candidates "${control[@]}" | not_drawn | shuf -n "$half" --random-source=<(random_source "$seed-control")
  fi
  if [ ${#datapath[@]} -gt 0 ]; then
    candidates "${datapath[@]}" | not_drawn | shuf -n "$((count - half))" --random-source=<(random_source "$seed-datapath")
  fi
} | python3 dv/mutants/pick.py >>"$table"
