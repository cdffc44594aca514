#!/usr/bin/env bash
# Apply each mutant of the table to a copy of the tree and run the test that should catch it.
# A mutant is killed when that test fails on a check, an assertion or its cycle watchdog.
# A build or generator error, a simulator crash or a wall-clock time-out is not a kill.
# Usage: run.sh runs every row and sums up; run.sh one ID runs one row into the results
# folder, so that make can schedule the rows among other jobs; run.sh summary sums up.
set -uo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/table.tsv
waivers=dv/mutants/waivers.txt
equivalents=dv/mutants/eqy/equivalent.txt
work=${BUILD:-build}/mutants
jobs=${JOBS:-$(nproc)}
mkdir -p "$work"

# COPY OF THE TREE
# Every tracked top-level entry is copied from the working tree, because the
# generators read more than the sources (the host test reads the register table
# of the interface specification).
make_copy() {
  local copy=$1
  rm -rf "$copy"
  mkdir -p "$copy"
  git ls-files | cut -d/ -f1 | sort -u | xargs cp -r -t "$copy"/
}

# OUTCOME OF ONE TEST RUN
# Every failure of the test rule names its cause, and a check failure in the
# simulator always prints "Assertion failed" in the log, so that line alone
# tells a check from a crash of the simulator.
classify() {
  local copy=$1 test=$2 line message
  line=$(grep -E "^(PASS|FAIL) $test( |$)" "$copy/make.log" | head -1)
  if [ -z "$line" ]; then
    echo "error: no result line in make.log"
  elif [[ "$line" == PASS* ]]; then
    echo "pass"
  elif [[ "$line" == *"(build)"* ]]; then
    echo "build-error"
  elif [[ "$line" == *"(generator)"* ]]; then
    echo "generator-error"
  elif [[ "$line" == *"(rc 124,"* ]]; then
    echo "timeout"
  else
    message=$(grep -m 1 -E '%(Error|Fatal).*Assertion failed' "$copy/build/test/$test/sim.log" 2>/dev/null)
    if [ -n "$message" ]; then
      echo "fail: ${message#*Assertion failed in }"
    else
      echo "crash: ${line#FAIL $test }"
    fi
  fi
}

# A row's build takes most of its time and its unit test runs for seconds, so the copy is
# compiled without optimization: build and test took 20.9 s of processor time against 28.8 s
# for out, 38 s against 62 s for loops and 67 s against 114 s for sob.
run_test() {
  make -C "$1" --no-print-directory "test-$2" BUILD=build JOBS=1 \
    UNIT_BUILD_FLAGS="${MUTANT_BUILD_FLAGS--CFLAGS -O0}" >"$1/make.log" 2>&1
  classify "$1" "$2"
}

# BASELINE
# A test that fails on the unchanged tree can kill nothing.
run_base() {
  local test=$1 copy=$work/base-$1 outcome
  # A pass of the same test in this tree's own test run stands for the baseline.
  if [ "$(cat "$tests_dir/$test/result" 2>/dev/null)" = pass ]; then
    echo "base-$test pass"
    return
  fi
  make_copy "$copy" || { echo "base-$test error: copy failed"; return; }
  outcome=$(run_test "$copy" "$test")
  echo "base-$test $outcome"
}

run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local copy=$work/$id outcome
  make_copy "$copy" || { echo "$id error: copy failed"; return; }
  python3 dv/mutants/apply.py "$copy/$file" "$copy/$file" "$line" "$old" "$new" || { echo "$id gone"; return; }
  if cmp -s "$file" "$copy/$file"; then
    echo "$id error: the copy is unchanged"
    return
  fi
  diff "$file" "$copy/$file" >"$copy/mutant.diff"
  outcome=$(run_test "$copy" "$test")
  case "$outcome" in
    pass) echo "$id survived" ;;
    fail:*) echo "$id killed ${outcome#fail: }" ;;
    *) echo "$id $outcome" ;;
  esac
  # The copy's build is several hundred megabytes and nothing reads it again.
  rm -rf "$copy/build"
}
# EQUIVALENCE PROOF
# A mutant listed as equivalent counts only when its proof passes in this run.
run_proof() {
  local id=$1 outcome
  outcome=$(BUILD=$work/proof JOBS=1 dv/mutants/eqy/prove.sh "$id" 2>&1 | tail -1)
  case "$outcome" in
    "$id: equivalent"*) echo "proof-$id equivalent" ;;
    *) echo "proof-$id not-proved ${outcome#$id: }" ;;
  esac
}
export -f make_copy classify run_test run_base run_one run_proof
# The test results that stand for the baselines: those of this tree's own test run, which
# make check takes from its coverage run.
tests_dir=$(realpath -m "${TESTS_DIR:-${BUILD:-build}/test}")
export work tests_dir

rows=$(tail -n +2 "$table" | grep -v '^#' | grep . | awk -F'\t' -v units="${MUTANT_UNITS:-}" '
  BEGIN { n = split(units, list, " "); for (i = 1; i <= n; i++) keep[list[i]] = 1 }
  { split($2, parts, "/"); if (n == 0 || (parts[2] in keep)) print }')
tests=$(printf '%s\n' "$rows" | awk -F'\t' 'NF >= 6 { print $6 }' | sort -u)

proofs=$(printf '%s\n' "$rows" | awk -F'\t' 'NF >= 6 { print $1 }' |
  grep -xF -f <(sed -e 's/#.*//' "$equivalents" 2>/dev/null | awk 'NF { print $1 }') || true)

# The proofs take over an hour, so by default a listed mutant counts as proved
# from the recorded run of make mutants-eqy, while its file is the one that run
# proved; MUTANT_PROOFS=1 runs them here.
listed=$proofs
[ "${MUTANT_PROOFS:-0}" = 1 ] || proofs=""

# Survivors without a proof or waiver that the known-issues list names
known=$(sed -e 's/#.*//' dv/known_issues.txt 2>/dev/null | awk '$1 ~ /^mutant_/ { sub(/^mutant_/, "", $1); print $1 }')

# Each row's outcome goes to a file of its own, with its wall time beside it
# and its processor time in the output of the shell's times builtin, which
# counts only this shell's children when it is not run in a subshell.
mkdir -p "$work/rows"
timed_row() {
  local id=$1 start outcome
  start=$(date +%s)
  outcome=$(run_one "$@")
  echo "$outcome" >"$work/rows/$id.txt"
  echo "$id $(($(date +%s) - start))" >"$work/rows/$id.time"
  times >"$work/rows/$id.cpu"
  echo "$outcome"
}
export -f timed_row

mode=${1:-all}
case "$mode" in
  one)
    row=$(printf '%s\n' "$rows" | awk -F'\t' -v id="${2:-}" '$1 == id')
    [ -n "$row" ] || { echo "${2:-}: no such row"; exit 1; }
    IFS=$'\t' read -r id file line old new test <<<"$row"
    rm -f "$work/rows/$id.txt"
    timed_row "$id" "$file" "$line" "$old" "$new" "$test"
    exit 0
    ;;
  all)
    rm -f "$work"/rows/*
    printf '%s\n' "$rows" | while IFS=$'\t' read -r id file line old new test; do
      [ -n "$id" ] && printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$test"
    done | xargs -0 -n 6 -P "$jobs" bash -c 'timed_row "$@"' _ >/dev/null
    ;;
  summary) ;;
  *)
    echo "unknown mode $mode"
    exit 1
    ;;
esac

# A row whose file is missing was never run, and counts as an error below.
{
  for id in $proofs; do
    printf 'proof\0%s\0\0\0\0\0' "$id"
  done
  for test in $tests; do
    printf 'base\0%s\0\0\0\0\0' "$test"
  done
} | xargs -0 -r -n 6 -P "$jobs" bash -c 'case "$1" in base) run_base "$2" ;; proof) run_proof "$2" ;; esac' _ \
  >"$work/base.txt"
printf '%s\n' "$rows" | awk -F'\t' 'NF >= 6 { print $1 }' | while read -r id; do
  if [ -s "$work/rows/$id.txt" ]; then cat "$work/rows/$id.txt"; else echo "$id error: not run"; fi
done | cat - "$work/base.txt" | sort >"$work/results.txt"

# SUMMARY
cat "$work/results.txt"
bad=0

# RECORDED PROOFS
# A listed row counts as proved from the recorded run only while its file has
# the sha256 that make mutants-eqy wrote beside the row when it proved it.
stale=""
if [ -z "$proofs" ]; then
  for id in $listed; do
    file=$(printf '%s\n' "$rows" | awk -F'\t' -v id="$id" '$1 == id { print $2 }')
    recorded=$(sed -e 's/#.*//' "$equivalents" | awk -v id="$id" '$1 == id { print $2 }')
    current=$(sha256sum "$file" 2>/dev/null | cut -d' ' -f1)
    if [ -z "$current" ]; then
      echo "$id: no sha256 of $file, so its recorded proof cannot be checked"
    elif [ "$recorded" = - ]; then
      echo "$id: no proof of $file as it stands is on record; make mutants-eqy proves it and records the file's sha256"
    elif [ "$current" != "$recorded" ]; then
      echo "$id: $file has changed since its recorded proof (sha256 $recorded recorded, $current now); make mutants-eqy proves it again"
    else
      continue
    fi
    stale="$stale $id"
    bad=$((bad + 1))
  done
fi

for test in $tests; do
  if ! grep -q "^base-$test pass$" "$work/results.txt"; then
    echo "test $test fails on the unchanged tree, so its mutants count for nothing"
    bad=$((bad + 1))
  fi
done
total=0
killed=0
equivalent=0
while read -r id outcome rest; do
  [[ "$id" == base-* || "$id" == proof-* ]] && continue
  total=$((total + 1))
  if [ "$outcome" = killed ]; then
    killed=$((killed + 1))
  elif [ "$outcome" = survived ] && grep -q "^proof-$id equivalent$" "$work/results.txt"; then
    equivalent=$((equivalent + 1))
    echo "$id proved equivalent"
  elif [ "$outcome" = survived ] && [ -z "$proofs" ] && printf '%s\n' $stale | grep -qx "$id"; then
    echo "$id survived, and its recorded proof does not stand for its file"
  elif [ "$outcome" = survived ] && [ -z "$proofs" ] && printf '%s\n' $listed | grep -qx "$id"; then
    equivalent=$((equivalent + 1))
    echo "$id proved equivalent by the recorded proof run"
  elif [ "$outcome" = survived ] && printf '%s\n' $known | grep -qx "$id"; then
    echo "$id survived, listed as a known issue"
  elif [ "$outcome" = survived ] && grep -q "^$id " "$waivers" 2>/dev/null; then
    echo "$id waived: $(grep "^$id " "$waivers" | cut -d' ' -f2-)"
  else
    bad=$((bad + 1))
  fi
done <"$work/results.txt"
for id in $proofs; do
  grep -q "^proof-$id equivalent$" "$work/results.txt" || { echo "$id: equivalence not proved"; bad=$((bad + 1)); }
done
waived=$(grep -c '^M' "$waivers" 2>/dev/null)
if [ "${waived:-0}" -gt 2 ]; then
  echo "$waived waivers, at most two are allowed"
  bad=$((bad + 1))
fi
echo "mutants: $killed killed, $equivalent proved equivalent, of $total rows"
echo "longest rows (s): $(cat "$work"/rows/*.time 2>/dev/null | sort -k2,2nr | head -5 | tr '\n' ' ')"
[ "$total" -gt 0 ] && [ "$bad" -eq 0 ]
