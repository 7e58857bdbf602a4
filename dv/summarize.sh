#!/usr/bin/env bash
# =============================================================================
# summarize.sh : print a results file and its closing count
# =============================================================================
# Exits non-zero on any FAIL or on an empty results file.
set -u
res=$1
[[ -s $res ]] || { echo "no tests ran"; exit 1; }
cat "$res"
pass=$(grep -Ec ' PASS( |$)' "$res")
fail=$(grep -c ' FAIL' "$res")
xfail=$(grep -Ec ' XFAIL( |$)' "$res")
xpass=$(grep -Ec ' XPASS( |$)' "$res")
echo "known failures: $xfail, known failures now passing: $xpass"
echo "$pass passed, $fail failed"
[[ $fail -eq 0 ]]
