#!/usr/bin/env bash
# =============================================================================
# run.sh : build and check the Murphi ordering models
# =============================================================================

set -u

if [ $# -ne 1 ]; then
  echo "usage: $0 BUILD_DIR" >&2
  exit 2
fi

here=$(cd "$(dirname "$0")" && pwd)
build=$1
limit=300
status=0

mkdir -p "$build" || exit 1
command -v rumur > /dev/null || { echo "FAIL  rumur not found"; exit 1; }

# -----------------------------------------------------------------------------
# Variant source with one constant changed
# -----------------------------------------------------------------------------

variant() {
  local source=$1 name=$2 constant=$3 value=$4
  sed -E "s/^( *${constant} *: *)true;/\1${value};/" "$source" > "$build/$name.m"
  if ! grep -Eq "^ *${constant} *: *${value};" "$build/$name.m"; then
    echo "FAIL  $name: constant $constant not found"
    return 1
  fi
}

# -----------------------------------------------------------------------------
# Build and run one model
# -----------------------------------------------------------------------------

# check NAME SOURCE DEADLOCK_MODE EXPECT, where EXPECT is "pass" or the error
# text the run must stop on.
check() {
  local name=$1 source=$2 deadlock=$3 expect=$4
  local log="$build/$name.log"

  if ! rumur -q --threads 2 --deadlock-detection "$deadlock" "$source" -o "$build/$name.c" \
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

admission=$here/admission.m
check admission "$admission" stuck pass || status=1

# The variants run without refresh blocks. With blocks every state has a step
# to another state, so stuck detection cannot fire and a deadlock shows only
# as a liveness failure, which takes several times longer to find.
sed -E 's/^( *REFRESH *: *)true;/\1false;/' "$admission" > "$build/admission_quiet.m"
if ! grep -Eq '^ *REFRESH *: *false;' "$build/admission_quiet.m"; then
  echo "FAIL  admission_quiet: constant REFRESH not found"
  status=1
fi
admission=$build/admission_quiet.m

if variant "$admission" admission_plan TRAIN_DROPS_CLAIMS false &&
   sed -Ei 's/^( *TRAIN_IGNORES_HEADS *: *)true;/\1false;/' \
     "$build/admission_plan.m" &&
   grep -Eq '^ *TRAIN_IGNORES_HEADS *: *false;' "$build/admission_plan.m"; then
  check admission_plan "$build/admission_plan.m" stuck deadlock || status=1
else
  status=1
fi
for constant in TRAIN_DROPS_CLAIMS TRAIN_IGNORES_HEADS; do
  name=admission_no_$(echo "$constant" | tr 'A-Z' 'a-z')
  if variant "$admission" "$name" "$constant" false; then
    check "$name" "$build/$name.m" stuck deadlock || status=1
  else
    status=1
  fi
done

# -----------------------------------------------------------------------------
# Column scheduler model
# -----------------------------------------------------------------------------

col_sched=$here/col_sched.m
check col_sched "$col_sched" off pass || status=1

for constant in CLOSE_BY_MODE URGENT_READS WITHDRAW_STALE; do
  name=col_sched_no_$(echo "$constant" | tr 'A-Z' 'a-z')
  if variant "$col_sched" "$name" "$constant" false; then
    check "$name" "$build/$name.m" off 'request older than the age bound' ||
      status=1
  else
    status=1
  fi
done

exit $status
