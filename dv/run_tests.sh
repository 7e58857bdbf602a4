#!/usr/bin/env bash
# =============================================================================
# run_tests.sh : run one simulation binary over a test list
# =============================================================================
# Usage: run_tests.sh SIM LIST OUTDIR
# Each LIST line: name seed [plusargs...]; '#' starts a comment.
# Prints one line per test: "<name>:<seed> PASS|FAIL|XFAIL|XPASS".
# A test passes when the simulation exits 0 and prints "TEST PASSED".
# Tests listed in dv/tests/known_fail.txt are reported XFAIL or XPASS.
set -u
sim=$1 list=$2 out=$3
known=dv/tests/known_fail.txt
mkdir -p "$out"
while read -r name seed args; do
  [[ -z "${name:-}" || "$name" == \#* ]] && continue
  log="$out/$name.$seed.log"
  timeout 900 "$sim" +TEST="$name" +verilator+seed+"$seed" +verilator+rand+reset+2 \
    $args > "$log" 2>&1
  rc=$?
  if [[ $rc -eq 0 ]] && grep -q "TEST PASSED" "$log"; then verdict=PASS; else verdict=FAIL; fi
  if [[ -f $known ]] && grep -qx "$name" <(sed 's/[[:space:]]*#.*//' "$known"); then
    [[ $verdict == PASS ]] && verdict=XPASS || verdict=XFAIL
  fi
  echo "$name:$seed $verdict"
done < "$list"
