#!/usr/bin/env bash
# =============================================================================
# run_tests.sh : run one simulation binary over a test list
# =============================================================================
# Usage: run_tests.sh SIM LIST OUTDIR
# A "%g" in SIM is replaced by the test's group, found from the dispatch file
# that names it (dv/tests/cou_tests_<group>.svh, or cou_tests.svh for core).
# Each LIST line: name seed [plusargs...]; '#' starts a comment.
# Prints one line per test: "<name>:<seed> PASS|FAIL|XFAIL|XPASS".
# A test passes when the simulation exits 0 and prints "TEST PASSED".
# Tests named in the file $KNOWN_FAIL, when set, are reported XFAIL or XPASS.
# TEST_JOBS tests run at once (default 4).
set -u
export sim=$1 out=$3
list=$2
mkdir -p "$out"

one() {
  local name=$1 seed=$2 args=${3:-}
  local log="$out/$name.$seed.log" verdict rc group bin
  group=$(grep -l "^[[:space:]]*\"$name\"[[:space:]]*:" dv/tests/cou_tests*.svh | head -1)
  group=${group##*/cou_tests}; group=${group%.svh}; group=${group#_}
  bin=${sim//%g/${group:-core}}
  # shellcheck disable=SC2086
  timeout 1800 "$bin" +TEST="$name" +verilator+seed+"$seed" +verilator+rand+reset+2 \
    $args > "$log" 2>&1
  rc=$?
  if [[ $rc -eq 0 ]] && grep -q "TEST PASSED" "$log"; then verdict=PASS; else verdict=FAIL; fi
  if [[ -n ${KNOWN_FAIL:-} ]] \
     && grep -qx "$name" <(sed 's/[[:space:]]*#.*//' "$KNOWN_FAIL"); then
    [[ $verdict == PASS ]] && verdict=XPASS || verdict=XFAIL
  fi
  echo "$name:$seed $verdict"
}
export -f one

sed 's/#.*//' "$list" | awk 'NF { name = $1; seed = $2; $1 = ""; $2 = ""; sub(/^ +/, ""); print name "\t" seed "\t" $0 }' \
  | xargs -P "${TEST_JOBS:-4}" -d '\n' -I{} bash -c 'IFS=$'"'"'\t'"'"' read -r n s a <<< "{}"; one "$n" "$s" "$a"'
