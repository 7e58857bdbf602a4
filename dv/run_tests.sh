#!/usr/bin/env bash
# =============================================================================
# run_tests.sh : run one simulation binary over a test list
# =============================================================================
# Usage: run_tests.sh SIM LIST OUTDIR
# A "%g" in SIM is replaced by the test's group, found from the dispatch file
# that names it (dv/tests/cou_tests_<group>.svh, or cou_tests.svh for core).
# Each LIST line: name seed [plusargs...]; '#' starts a comment.
# Prints one line per test: "<name>:<seed> PASS|FAIL|XFAIL|XPASS <wall s> <cpu s>".
# A test passes when the simulation exits 0 and prints "TEST PASSED".
# Runs named in the file $KNOWN_FAIL, when set, are reported XFAIL or XPASS.
# A line of that file names a test (every seed) or one run as name:seed.
# TEST_JOBS tests run at once (default 4). With COV_DIR set, each run writes
# its coverage data there. With FIRST_FAIL set, no test starts after a failure.
# With ORDER naming a file of "<name>:<seed> <seconds>" lines, the longest
# runs start first and runs not in the file ahead of them.
set -u
export sim=$1 out=$3
list=$2
mkdir -p "$out" ${COV_DIR:+"$COV_DIR"}

one() {
  local name=$1 seed=$2 args=${3:-}
  local log="$out/$name.$seed.log" verdict rc group bin
  group=$(grep -l "^[[:space:]]*\"$name\"[[:space:]]*:" dv/tests/cou_tests*.svh | head -1)
  group=${group##*/cou_tests}; group=${group%.svh}; group=${group#_}
  bin=${sim//%g/${group:-core}}
  local start=$EPOCHREALTIME
  # shellcheck disable=SC2086
  timeout 1800 "$bin" +TEST="$name" +verilator+seed+"$seed" +verilator+rand+reset+2 \
    ${COV_DIR:+"+verilator+coverage+file+$COV_DIR/$name.$seed.dat"} $args > "$log" 2>&1
  rc=$?
  if [[ $rc -eq 0 ]] && grep -q "TEST PASSED" "$log"; then verdict=PASS; else verdict=FAIL; fi
  if [[ -n ${KNOWN_FAIL:-} ]] \
     && grep -qxE "$name(:$seed)?" <(sed 's/[[:space:]]*#.*//' "$KNOWN_FAIL"); then
    [[ $verdict == PASS ]] && verdict=XPASS || verdict=XFAIL
  fi

  # Fields 16 and 17 of the shell's stat are its children's CPU ticks
  local stat
  read -ra stat < "/proc/$BASHPID/stat"
  awk -v t="$name:$seed $verdict" -v a="$start" -v b="$EPOCHREALTIME" \
      -v cpu=$(( stat[15] + stat[16] )) -v hz="$(getconf CLK_TCK)" \
      'BEGIN { printf "%s %.1f %.1f\n", t, b - a, cpu / hz }'

  # Exit status 255 stops xargs from starting more tests
  [[ -n ${FIRST_FAIL:-} && $verdict == FAIL ]] && return 255
  return 0
}
export -f one

sed 's/#.*//' "$list" \
  | awk -v order="${ORDER:-/dev/null}" '
      BEGIN { while ((getline entry < order) > 0) if (entry !~ /^#/) { split(entry, f, " "); seconds[f[1]] = f[2] } }
      NF { name = $1; seed = $2; $1 = ""; $2 = ""; sub(/^ +/, "")
           key = name ":" seed; t = (key in seconds) ? seconds[key] : 1e9
           printf "%012.1f\t%s\t%s\t%s\n", t, name, seed, $0 }' \
  | sort -s -r -k1,1 | cut -f2- \
  | xargs -P "${TEST_JOBS:-4}" -d '\n' -I{} bash -c 'IFS=$'"'"'\t'"'"' read -r n s a <<< "{}"; one "$n" "$s" "$a"'

# xargs exits 124 after a stop on the first failure, which the lines report
status=${PIPESTATUS[-1]}
[[ $status -eq 124 && -n ${FIRST_FAIL:-} ]] && exit 0
exit "$status"
