#!/usr/bin/env bash
# =============================================================================
# run.sh : build and check the Murphi ordering models
# =============================================================================

set -u

if [ $# -lt 1 ] || [ $# -gt 2 ]; then
  echo "usage: $0 BUILD_DIR [admission|col_sched]" >&2
  exit 2
fi

here=$(cd "$(dirname "$0")" && pwd)
build=$1
models=${2:-all}
limit=300
threads=${MURPHI_THREADS:-2}
status=0

mkdir -p "$build" || exit 1
command -v rumur > /dev/null || { echo "FAIL  rumur not found"; exit 1; }

# -----------------------------------------------------------------------------
# Variant source with constants set false and, optionally, one scenario
# -----------------------------------------------------------------------------

# variant SOURCE NAME SCENARIO CONSTANT..., where SCENARIO is a number or
# "all". A CONSTANT of the form NAME=VALUE sets a numeric constant instead.
variant() {
  local source=$1 name=$2 scenario=$3
  shift 3
  cp "$source" "$build/$name.m" || return 1
  if [ "$scenario" != all ]; then
    sed -Ei "s/^ruleset s : scenario_t do/ruleset s : ${scenario}..${scenario} do/" "$build/$name.m"
    if ! grep -Eq "^ruleset s : ${scenario}\.\.${scenario} do" "$build/$name.m"; then
      echo "FAIL  $name: scenario start states not found"
      return 1
    fi
  fi
  local constant
  for constant in "$@"; do
    if [[ $constant == *=* ]]; then
      sed -Ei "s/^( *${constant%%=*} *: *)[0-9]+;/\1${constant#*=};/" "$build/$name.m"
      if ! grep -Eq "^ *${constant%%=*} *: *${constant#*=};" "$build/$name.m"; then
        echo "FAIL  $name: constant ${constant%%=*} not found"
        return 1
      fi
      continue
    fi
    sed -Ei "s/^( *${constant} *: *)true;/\1false;/" "$build/$name.m"
    if ! grep -Eq "^ *${constant} *: *false;" "$build/$name.m"; then
      echo "FAIL  $name: constant $constant not found"
      return 1
    fi
  done
}

# -----------------------------------------------------------------------------
# Build and run one model
# -----------------------------------------------------------------------------

# check NAME SOURCE DEADLOCK_MODE EXPECT, where EXPECT is "pass" or the error
# text the run must stop on.
check() {
  local name=$1 source=$2 deadlock=$3 expect=$4
  local log="$build/$name.log"

  if ! rumur -q --threads "$threads" --set-capacity 67108864 --deadlock-detection "$deadlock" "$source" -o "$build/$name.c" \
       > "$build/$name.rumur.log" 2>&1; then
    echo "FAIL  $name: rumur did not build the model"
    return 1
  fi
  if ! cc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread \
       > "$build/$name.cc.log" 2>&1; then
    echo "FAIL  $name: C build failed"
    return 1
  fi

  local start end rc
  start=$(date +%s)
  timeout "$limit" "$build/$name" > "$log" 2>&1
  rc=$?
  end=$(date +%s)

  local summary
  summary=$(grep -Eo '[0-9]+ states, [0-9]+ rules fired' "$log" | tail -1)
  if [ $rc -eq 124 ]; then
    echo "FAIL  $name: no result within ${limit} s"
    return 1
  fi
  if [ -z "$summary" ]; then
    echo "FAIL  $name: verifier exited $rc without a summary"
    return 1
  fi

  if [ "$expect" = pass ]; then
    if [ $rc -eq 0 ] && grep -q 'No error found' "$log"; then
      echo "PASS  $name: $summary in $((end - start)) s"
      return 0
    fi
    local error
    error=$(grep -A2 'error trace for the error' "$log" | sed -n 3p | sed 's/^\s*//')
    [ -n "$error" ] || error=$(grep -m1 'not hit' "$log" | sed 's/^\s*//')
    echo "FAIL  $name: ${error:-exit $rc} ($summary, trace in $log)"
    return 1
  fi

  if [ $rc -ne 0 ] && grep -A2 'error trace for the error' "$log" | grep -q "$expect"; then
    echo "CEX   $name: expected counterexample found ($expect), $summary in $((end - start)) s"
    return 0
  fi
  echo "FAIL  $name: expected counterexample '$expect' not found (exit $rc)"
  return 1
}

# -----------------------------------------------------------------------------
# Admission model
# -----------------------------------------------------------------------------

if [ "$models" = all ] || [ "$models" = admission ]; then

admission=$here/admission.m
check admission "$admission" stuck pass || status=1

# The same rules with three RD_row entries per pseudo-channel, which lets a
# port hold two unstarted rows beside another port's row. To keep the run
# within the limit a row starts in the step that chooses it and no choice
# is returned. The two-entry run covers the steps between.
# No chosen row waits for its start there, so the cover of a 64-byte read
# waiting for one is removed.
three=$build/admission_three_entries.m
if variant "$admission" admission_three_entries all RD_ENTRIES=3 REFRESH_RETURNS CLASH_RETURNS \
  SPLIT_START \
  && sed -i '/^cover "column read of its ID waits for a chosen RD_row"/,/^  end end;/d' "$three" \
  && ! grep -q 'waits for a chosen RD_row' "$three"; then
  check admission_three_entries "$three" stuck pass || status=1
else
  echo "FAIL  admission_three_entries: variant not built"
  status=1
fi

# Each variant removes one rule of the specification, or sets it back as the
# architecture first stated it, and must stop on its counterexample. Stalls
# and training are turned off where the counterexample does not need them,
# because stuck detection fires only once both one-shot events have been used.
# Returned choices are turned off where a return would stop the run on
# another check first.
# A numeric setting widens a check that would otherwise stop the run first,
# or adds the row entry that the counterexample needs.
run_variant() {
  local name=$1 expect=$2 scenario=$3
  shift 3
  if variant "$admission" "$name" "$scenario" "$@"; then
    check "$name" "$build/$name.m" stuck "$expect" || status=1
  else
    status=1
  fi
}

run_variant admission_plan deadlock 0 ORDER_ACROSS_PCS UNCHOSEN_FREE HEAD_BLOCKS_CHOICE \
  STALL TRAINING REFRESH_RETURNS CLASH_RETURNS
run_variant admission_no_stuck_row_passed deadlock 3 STUCK_ROW_PASSED TRAINING \
  BEHIND_ROW_WAITS=8
run_variant admission_no_token_needs_space deadlock 2 TOKEN_NEEDS_SPACE TRAINING
run_variant admission_no_park_leaves_entry 'rows that cannot reserve leave a row entry' 4 \
  PARK_LEAVES_ENTRY TRAINING
run_variant admission_no_head_pending 'column head waits on ownership' 5 \
  HEAD_BLOCKS_CHOICE STALL TRAINING
run_variant admission_no_token_yields 'column head waits on ownership' 5 \
  TOKEN_YIELDS STALL TRAINING
run_variant admission_no_bypass 'read behind its rows' 6 BYPASS STALL TRAINING
run_variant admission_no_promotion 'read behind its rows' 6 PROMOTE STALL TRAINING
run_variant admission_same_id_promotion_only 'read behind its rows' 6 PROMOTE_OLDER \
  STALL TRAINING RD_ENTRIES=3
run_variant admission_writes_wait_for_rows deadlock 7 OTHER_WRITES_FIRST TRAINING
run_variant admission_own_row_write_at_choice deadlock 8 OWN_WRITES_WAIT STALL TRAINING \
  BEHIND_ROW_WAITS=8
run_variant admission_token_in_training deadlock 2 TRAIN_DROPS_TOKEN
run_variant admission_no_row_block_order 'row read misses a write' 8 ROW_BLOCK_ORDER \
  STALL TRAINING
run_variant admission_no_column_block_order deadlock 8 COLUMN_BLOCK_ORDER STALL TRAINING
run_variant admission_start_at_choice_clash 'later read of an ID returns older data' 9 \
  START_AT_ACT REFRESH_RETURNS STALL TRAINING
run_variant admission_start_at_choice_refresh 'later read of an ID returns older data' 9 \
  START_AT_ACT CLASH_RETURNS STALL TRAINING

fi

# -----------------------------------------------------------------------------
# Column scheduler model
# -----------------------------------------------------------------------------

if [ "$models" = all ] || [ "$models" = col_sched ]; then

col_sched=$here/col_sched.m
check col_sched "$col_sched" off pass || status=1

for constant in CLOSE_BY_MODE URGENT_READS WITHDRAW_STALE; do
  name=col_sched_no_$(echo "$constant" | tr 'A-Z' 'a-z')
  if variant "$col_sched" "$name" all "$constant"; then
    check "$name" "$build/$name.m" off 'request older than the age bound' ||
      status=1
  else
    status=1
  fi
done

fi

exit $status
