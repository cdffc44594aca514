#!/usr/bin/env bash
# Prove mutants of the table equivalent to the design with eqy.
# Usage: prove.sh [ID...], by default every mutant listed in equivalent.txt here.
# A file ID.eqy here replaces the default match, collect and strategy sections.
# A file ID.args here gives one line of extra reader options per build of the module,
# such as a parameter set of another instance; the row is proved when every build is.
# A file ID.top here names the module to prove when the line lies in a package.
set -uo pipefail
cd "$(dirname "$0")/../../.."

table=dv/mutants/table.tsv
here=dv/mutants/eqy
work=$(realpath -m "${BUILD:-build}/mutants/eqy")
EQY=${EQY:-eqy}
mkdir -p "$work"

ids=("$@")
if [ ${#ids[@]} -eq 0 ]; then
  mapfile -t ids < <(sed -e 's/#.*//' "$here/equivalent.txt" | awk 'NF { print $1 }')
fi
if [ ${#ids[@]} -eq 0 ]; then
  echo "no mutant to prove"
  exit 1
fi

# SOURCES OF A UNIT
# The package, the library wrappers and the unit's own list, without its bound checkers.
sources() {
  local unit=$1
  echo rtl/jh_pkg.sv
  ls rtl/lib/*.sv
  sed -e 's/#.*//' "rtl/$unit/$unit.f" | awk 'NF { print $1 }' | grep -v '_checker\.sv$' | sed "s|^|rtl/$unit/|"
}

# The RAM wrappers stand as black boxes on both sides, because no mutant is
# drawn in them and the soft-bit buffer is far too large to map to flops.
# Every instance of a wrapper shares one black box, so the port widths of the
# instances are kept as they are rather than cut to the wrapper's defaults.
rams=$(for ram in rtl/lib/jh_ram_*.sv; do printf -- '--blackboxed-module %s ' "$(basename "$ram" .sv)"; done)

# RECORDED HASH
# A proof writes the sha256 of the file it was run on beside its row in
# equivalent.txt, which is how a row of that list gets a new hash.
record() {
  local id=$1 hash=$2
  if ! sed -e 's/#.*//' "$here/equivalent.txt" | awk -v id="$id" '$1 == id { found = 1 } END { exit !found }'; then
    echo "$id: not listed in $here/equivalent.txt, so its hash is not recorded"
    return
  fi
  (
    flock 9
    sed -E -i "s/^($id[[:space:]]+)[^[:space:]]+/\\1$hash/" "$here/equivalent.txt"
  ) 9>"$work/equivalent.lock"
}

status=0
for id in "${ids[@]}"; do
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  if [ -z "$row" ]; then
    echo "$id: not in the table"
    status=1
    continue
  fi
  IFS=$'\t' read -r _ file line old new _ <<<"$row"
  unit=$(echo "$file" | cut -d/ -f2)
  module=$(basename "$file" .sv)
  [ -f "$here/$id.top" ] && module=$(awk 'NF { print $1; exit }' "$here/$id.top")
  dir=$work/$id
  rm -rf "$dir"
  mkdir -p "$dir/gate"

  hash=$(sha256sum "$file" | cut -d' ' -f1)

  # MUTATED COPY
  python3 dv/mutants/apply.py "$file" "$dir/gate/$(basename "$file")" "$line" "$old" "$new" || { echo "$id: line gone"; status=1; continue; }
  gold=$(sources "$unit" | sed "s|^|$PWD/|" | tr '\n' ' ')
  gate=$(sources "$unit" | sed "s|^|$PWD/|;s|$PWD/$file|$dir/gate/$(basename "$file")|" | tr '\n' ' ')

  # BUILDS
  # One build with the module's defaults, or one per line of ID.args.
  builds=("")
  if [ -f "$here/$id.args" ]; then
    mapfile -t builds < <(sed -e 's/#.*//' "$here/$id.args" | awk 'NF')
  fi

  proved=1
  for index in "${!builds[@]}"; do
    options=${builds[$index]}
    run=$dir
    [ ${#builds[@]} -gt 1 ] && run=$dir/build$index && mkdir -p "$run"

    # CONFIG
    {
      for side in gold gate; do
        [ $side = gold ] && list=$gold || list=$gate
        printf '[%s]\nread_slang %s%s--top %s %s\n' $side "$list" "${options:+$options }" "$module" "$rams"
        printf 'hierarchy -check -top %s -keep_portwidths\nproc\nopt_expr -keepdc\nopt_clean\n' "$module"
        printf 'opt -noff -keepdc\nwreduce -keepdc\nmemory_collect\nmemory_map\nopt_clean\n\n'
      done
      if [ -f "$here/$id.eqy" ]; then
        cat "$here/$id.eqy"
      else
        printf '[collect *]\njoin *\n\n[strategy sby]\nuse sby\ndepth 10\nengine smtbmc bitwuzla\n'
      fi
    } >"$run/$id.eqy"

    (cd "$run" && timeout 3600 "$EQY" -j "${JOBS:-1}" -f "$id.eqy" >eqy.log 2>&1)
    rc=$?
    if [ $rc -ne 0 ] || ! grep -q 'Successfully proved designs equivalent' "$run/eqy.log"; then
      echo "$id: build ${index}${options:+ ($options)} not proved, rc $rc ($run/eqy.log)"
      proved=0
      break
    fi
  done

  if [ $proved = 1 ]; then
    record "$id" "$hash"
    echo "$id: equivalent ($dir)"
  else
    echo "$id: not proved ($dir)"
    status=1
  fi
done
exit $status
