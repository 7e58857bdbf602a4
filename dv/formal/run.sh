#!/usr/bin/env bash
# =============================================================================
# run.sh : run every SymbiYosys proof in parallel, one line each
# =============================================================================

set -u

if [ $# -lt 1 ]; then
  echo "usage: $0 BUILD_DIR [PROOF ...]" >&2
  exit 2
fi

here=$(cd "$(dirname "$0")" && pwd)
mkdir -p "$1" || exit 1
build=$(cd "$1" && pwd)
shift

jobs=${FORMAL_JOBS:-$(nproc)}
limit=${FORMAL_TIMEOUT:-720}

command -v sby > /dev/null || { echo "FAIL  sby not found"; exit 1; }
command -v timeout > /dev/null || { echo "FAIL  timeout not found"; exit 1; }
export TMPDIR=/tmp
export YOSYS_MAX_THREADS=1

# -----------------------------------------------------------------------------
# Proof list
# -----------------------------------------------------------------------------
# The longest proofs start first so that the short ones fill in behind them.
# The two timing proofs each run a base case and an induction step at once,
# so they are kept apart.
first=(fv_timing fv_qos fv_col_sched fv_timing_rtp fv_axi_rd_order fv_refresh fv_drift
  fv_firewall fv_drift_cover fv_row_gen_live)

if [ $# -gt 0 ]; then
  names=("$@")
else
  names=()
  for name in "${first[@]}"; do
    [ -f "$here/$name.sby" ] && names+=("$name")
  done
  for sby in "$here"/fv_*.sby; do
    name=$(basename "$sby" .sby)
    [[ " ${names[*]} " == *" $name "* ]] || names+=("$name")
  done
fi

for name in "${names[@]}"; do
  [ -f "$here/$name.sby" ] || { echo "FAIL  $name: no script $here/$name.sby"; exit 1; }
done

# -----------------------------------------------------------------------------
# One proof
# -----------------------------------------------------------------------------
# The result is taken from the sby summary only. Anything but PASS, including
# the time limit, an error or an unreadable log, counts as a failure. On the
# limit sby gets SIGTERM and stops its own engine processes.
prove() {
  local name=$1 sby work log mode depth engine result seconds how start rc
  sby=$here/$name.sby
  work=$build/$name
  log=$build/$name.log
  mode=$(sed -n 's/^mode *//p' "$sby")
  depth=$(sed -n 's/^depth *//p' "$sby")
  engine=$(sed -n '/^\[engines\]/{n;p}' "$sby")

  start=$(date +%s)
  (cd "$here" && exec timeout -k 30 "$limit" sby -f -d "$work" "$name.sby") > "$log" 2>&1
  rc=$?
  seconds=$(($(date +%s) - start))

  result=$(sed -n 's/.*DONE (\([A-Z]*\), rc=.*/\1/p' "$log" | tail -1)
  if [ "$rc" = 124 ] || [ "$rc" = 137 ]; then
    result="TIMEOUT after ${limit} s"
  fi

  case "$mode" in
    bmc) how="bmc depth ${depth}" ;;
    cover) how="cover depth ${depth}" ;;
    prove)
      case "$engine" in
        smtbmc*) how="k-induction depth ${depth:-20}" ;;
        *) how="unbounded (${engine})" ;;
      esac
      ;;
    *) how="mode ${mode:-unknown}" ;;
  esac

  if [ "$result" = PASS ]; then
    printf 'PASS  %-19s %-34s %5s s\n' "$name" "$how" "$seconds" > "$build/$name.result"
  else
    printf 'FAIL  %-19s %-34s %5s s  %s (log %s)\n' "$name" "$how" "$seconds" \
      "${result:-no result}" "$log" > "$build/$name.result"
  fi
}

# -----------------------------------------------------------------------------
# Every proof, at most FORMAL_JOBS at a time
# -----------------------------------------------------------------------------
started=$(date +%s)
running=0
for name in "${names[@]}"; do
  rm -f "$build/$name.result"
  if [ "$running" -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
  prove "$name" &
  running=$((running + 1))
done
wait

status=0
for name in "${names[@]}"; do
  if [ -f "$build/$name.result" ]; then
    cat "$build/$name.result"
    grep -q '^PASS' "$build/$name.result" || status=1
  else
    printf 'FAIL  %-19s no result\n' "$name"
    status=1
  fi
done
printf '%d proofs, %d jobs, limit %d s each, %d s in all\n' "${#names[@]}" "$jobs" "$limit" \
  "$(($(date +%s) - started))"

exit $status
