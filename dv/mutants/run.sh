#!/usr/bin/env bash
# =============================================================================
# run.sh : apply each mutant to a copy and run the test that must catch it
# =============================================================================
# Usage: dv/mutants/run.sh BUILD [ID ...]
# Runs the rows of dv/mutants/mutants.tsv whose unit is listed in
# dv/mutants/ci_units.txt (or the IDs given). A mutant is killed when its test
# fails or its cycle watchdog fires, so no test starts after the first
# failure. A mutant that no longer applies or does not build is reported as an
# error, never as a kill. Each line ends with the mutant's wall time. KEEP=1
# keeps each copy and its build.
set -uo pipefail
cd "$(dirname "$0")/../.."
build=$(realpath -m "$1"); shift
ids=("$@")
table=dv/mutants/mutants.tsv
mkdir -p "$build/mutants"

# The copies share one compiler cache, so each rebuilds only the C++ that its
# fault changed, and take no settings from a calling make.
unset MAKEFLAGS MFLAGS MAKELEVEL
export CCACHE_DIR=${CCACHE_DIR:-$build/ccache}
export FIRST_FAIL=1 TEST_JOBS=${MUTANT_TEST_JOBS:-2} UNIT_BUILD_JOBS=${MUTANT_BUILD_JOBS:-2}

one() {
  local id=$1 file line unit old new test
  IFS=$'\t' read -r _ file line unit old new test < <(grep -P "^$id\t" dv/mutants/mutants.tsv)
  local dir=$build/mutants/$id
  rm -rf "$dir"; mkdir -p "$dir/src"
  git ls-files -z | xargs -0 cp --parents -t "$dir/src"
  python3 - "$dir/src/$file" "$line" "$old" "$new" <<'PY' || { echo "$id $unit ERROR-line-gone"; return; }
import sys
path, n, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
if lines[n - 1].strip() != old:
    sys.exit(1)
indent = lines[n - 1][: len(lines[n - 1]) - len(lines[n - 1].lstrip())]
lines[n - 1] = indent + new
open(path, "w").write("\n".join(lines))
PY
  local kind=${test%%:*} name=${test#*:}
  local tests verdict
  # A surviving row proved equivalent to the design counts as waived
  if [[ $kind == equiv ]]; then
    if dv/mutants/equiv.sh "$build" "$id" > "$dir/run.log" 2>&1 \
       && grep -q " EQUIVALENT$" "$dir/run.log"; then
      echo "$id $unit EQUIVALENT"
    else
      echo "$id $unit NOT-PROVED"
    fi
    rm -rf "$dir/src"
    return
  fi
  if [[ $kind == unit ]]; then
    (cd "$dir/src" && make -s test-unit UNITS="$name" BUILD="$dir/build") > "$dir/run.log" 2>&1
    tests=$dir/build/unit/results.txt
  else
    (cd "$dir/src" && grep -E "^$name " dv/tests/top_tests.txt > "$dir/list.txt" \
      && group=$(grep -l "^[[:space:]]*\"$name\"[[:space:]]*:" dv/tests/cou_tests*.svh | head -1) \
      && group=${group##*/cou_tests} && group=${group%.svh} && group=${group#_} \
      && make -s test-top BUILD="$dir/build" TOP_LIST="$dir/list.txt" TOP_GROUPS="${group:-core}") \
      > "$dir/run.log" 2>&1
    tests=$dir/build/top/results.txt
  fi
  if grep -q "BUILD FAILED\|build FAIL" "$dir/run.log" "$tests" 2> /dev/null || [[ ! -s $tests ]]; then
    verdict=ERROR-no-build
  elif grep -q " FAIL" "$tests"; then
    verdict=KILLED
  elif grep -q "^$id[[:space:]]" dv/mutants/waivers.txt; then
    verdict=WAIVED
  else
    verdict=SURVIVED
  fi

  # Keep the logs and drop the copy and its binaries, which hold about 170 MB
  # per top-level mutant
  [[ -s $tests ]] && cp "$tests" "$dir/results.txt"
  [[ -n ${KEEP:-} ]] || rm -rf "$dir/src" "$dir/build"
  echo "$id $unit $verdict"
}
export -f one
export build

if (( ${#ids[@]} )); then
  sel=$(printf '%s\n' "${ids[@]}")
else
  sel=$(tail -n +2 "$table" | awk -F'\t' 'NR==FNR { ci[$1]; next } ($4 in ci) { print $1 }' \
        <(grep -v '^#' dv/mutants/ci_units.txt) -)
fi
[[ -n $sel ]] || { echo "no mutants selected"; exit 1; }

# Fill the cache from the design as it is, one build per unit
units=$(for id in $sel; do grep -P "^$id\t" "$table" | cut -f7; done | sed -n 's/^unit://p' | sort -u)
if [[ -n $units ]]; then
  make -s test-unit UNITS="$(echo $units)" UNIT_JOBS="${MUTANT_JOBS:-4}" BUILD="$build/mutants/base" \
    > "$build/mutants/base.log" 2>&1
  rm -rf "$build/mutants/base"
fi
printf '%s\n' "$sel" \
  | xargs -P "${MUTANT_JOBS:-4}" -I{} bash -c 's=$EPOCHREALTIME; r=$(one {}); awk -v r="$r" -v a="$s" -v b="$EPOCHREALTIME" '"'"'BEGIN { printf "%s %.0f\n", r, b - a }'"'" \
  | sort | tee "$build/mutants/results.txt"
res=$build/mutants/results.txt
echo "$(grep -c ' KILLED ' "$res") killed, $(grep -c ' EQUIVALENT ' "$res") proved equivalent, $(grep -c ' WAIVED ' "$res") waived survivors, $(grep -Evc ' (KILLED|EQUIVALENT|WAIVED) ' "$res") failed"

# At most two rows of the whole table may stand without a kill, proved
# equivalent or waived with a reason in waivers.txt
unkilled=$(( $(grep -Pc '\tequiv:' "$table") + $(grep -c '^M' dv/mutants/waivers.txt) ))
(( unkilled <= 2 )) || { echo "error: $unkilled rows stand without a kill, at most 2 may"; exit 1; }
! grep -Eqv " (KILLED|EQUIVALENT|WAIVED) " "$res"
