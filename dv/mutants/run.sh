#!/usr/bin/env bash
# Apply each mutant of the table to a copy of the tree and run the test that should catch it.
# A mutant is killed when that test fails; a build error or a wall-clock time-out is not a kill.
set -uo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/table.tsv
waivers=dv/mutants/waivers.txt
work=${BUILD:-build}/mutants
jobs=${JOBS:-$(nproc)}
mkdir -p "$work"

run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local copy=$work/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r rtl dv sw formal mk Makefile tools lint "$copy"/
  python3 - "$copy/$file" "$line" "$old" "$new" <<'PY' || { echo "$id gone"; return; }
import sys
path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
# A line moved by a later edit is found again by its text, if that text is unique.
if line > len(lines) or lines[line - 1].strip() != old:
    same = [number for number, text in enumerate(lines, 1) if text.strip() == old]
    if len(same) != 1:
        sys.exit(1)
    line = same[0]
indent = lines[line - 1][: len(lines[line - 1]) - len(lines[line - 1].lstrip())]
lines[line - 1] = indent + new
open(path, "w").write("\n".join(lines))
PY
  make -C "$copy" --no-print-directory "test-$test" BUILD=build >"$copy/make.log" 2>&1
  if grep -q "(build)\|(generator)" "$copy/make.log"; then
    echo "$id build-error"
  elif grep -q "^FAIL $test" "$copy/make.log"; then
    echo "$id killed"
  else
    echo "$id survived"
  fi
}
export -f run_one
export work

tail -n +2 "$table" | grep -v '^#' | grep . | awk -F'\t' -v units="${MUTANT_UNITS:-}" '
  BEGIN { n = split(units, list, " "); for (i = 1; i <= n; i++) keep[list[i]] = 1 }
  { split($2, parts, "/"); if (n == 0 || (parts[2] in keep)) print }' |
  while IFS=$'\t' read -r id file line old new test; do
    printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$test"
  done | xargs -0 -n 6 -P "$jobs" bash -c 'run_one "$@"' _ | sort >"$work/results.txt"

cat "$work/results.txt"
total=$(wc -l <"$work/results.txt")
killed=$(grep -c ' killed$' "$work/results.txt")
bad=0
while read -r id outcome; do
  [ "$outcome" = killed ] && continue
  if [ "$outcome" = survived ] && grep -q "^$id " "$waivers" 2>/dev/null; then
    echo "$id waived: $(grep "^$id " "$waivers" | cut -d' ' -f2-)"
    continue
  fi
  bad=$((bad + 1))
done <"$work/results.txt"
echo "mutants: $killed killed of $total run"
[ "$total" -gt 0 ] && [ "$bad" -eq 0 ]
