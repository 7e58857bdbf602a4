#!/usr/bin/env bash
# =============================================================================
# pnr.sh : ASAP7 layout of units and the routed checks
# =============================================================================

# Usage: syn/pnr.sh BUILD_DIR [UNIT ...]
# Each unit runs the stock flow from syn/config.mk and syn/constraint.sdc to
# the final report, then pnr_check.tcl, PNR_JOBS units at a time. A unit
# with COU_REDUCE set in config.mk is laid out from a copy of cou_pkg.sv
# with those parameters changed. Exit status 1 means a unit failed the flow
# or a check: an unrouted net, a router DRC violation, a negative setup or
# hold slack at either corner, or a missing result. PNR_CHECK_ONLY=1 runs
# the check again on the routed units.

set -euo pipefail

repo=$(cd "$(dirname "$0")/.." && pwd)
build=$(realpath -m "${1:?usage: syn/pnr.sh BUILD_DIR [UNIT ...]}")
shift
units=("$@")

: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow folder}"

export TMPDIR=/tmp
export NUM_CORES=${NUM_CORES:-2}
jobs=${PNR_JOBS:-2}
limit=${PNR_TIME_LIMIT:-14400}
check_only=${PNR_CHECK_ONLY:-0}

flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$repo/syn/config.mk" WORK_HOME="$build/orfs")
mkdir -p "$build"

if [ ${#units[@]} -eq 0 ]; then
  read -r -a units <<< "$("${flow[@]}" print-COU_UNITS | sed -n 's/^COU_UNITS: //p')"
  if [ ${#units[@]} -eq 0 ]; then
    echo "no COU_UNITS in syn/config.mk" >&2
    exit 1
  fi
fi

# -----------------------------------------------------------------------------
# Reduced package
# -----------------------------------------------------------------------------
# Writes UNIT's copy of cou_pkg.sv and prints its path, or nothing for a
# unit at full size. Every NAME=VALUE must land on a localparam line.
reduced_package() {
  local unit=$1 pairs pair name value
  pairs=$("${flow[@]}" DESIGN_NAME="$unit" print-COU_REDUCE | sed -n 's/^COU_REDUCE: //p')
  if [ -z "$pairs" ]; then
    return 0
  fi
  local package="$build/reduced/$unit/cou_pkg.sv"
  mkdir -p "$(dirname "$package")"
  cp "$repo/rtl/cou_pkg.sv" "$package"
  for pair in $pairs; do
    name=${pair%%=*}
    value=${pair#*=}
    sed -Ei "s/^( *localparam int $name = )[0-9]+;/\1$value;/" "$package"
    if ! grep -Eq "^ *localparam int $name = $value;" "$package"; then
      echo "no localparam $name in cou_pkg.sv" >&2
      return 1
    fi
  done
  echo "$package"
}

# -----------------------------------------------------------------------------
# One unit
# -----------------------------------------------------------------------------
# Writes one verdict line to UNIT.verdict and returns 1 on a failure.
layout() {
  local unit=$1
  local log="$build/$unit.flow.log"
  local report="$build/$unit.check"
  local verdict="$build/$unit.verdict"
  local package args=(DESIGN_NAME="$unit")
  rm -f "$report" "$report.paths" "$report.tree" "$verdict"
  if [ "$check_only" != 1 ]; then
    rm -f "$report.cts_tree"
    : > "$log"
  fi

  if ! package=$(reduced_package "$unit" 2>> "$log"); then
    printf '%-15s FAIL reduced package, see %s\n' "$unit" "$log" > "$verdict"
    return 1
  fi
  if [ -n "$package" ]; then
    args+=(COU_PKG="$package")
  fi

  # Every layout starts from synthesis, because the flow does not track
  # the settings of config.mk. The clock tree step keeps a snapshot of the
  # tree before its timing repair, whose latency goes to UNIT.check.cts_tree
  # even when a later step fails.
  local usage="" start=$SECONDS flow_status=0
  if [ "$check_only" != 1 ]; then
    "${flow[@]}" "${args[@]}" clean_all >> "$log" 2>&1 || flow_status=1
    /usr/bin/time -f '%e %M' -o "$build/$unit.flow.usage" \
      timeout "$limit" "${flow[@]}" "${args[@]}" CTS_SNAPSHOTS=1 >> "$log" 2>&1 || flow_status=1
    usage=$(awk -v s=$((SECONDS - start)) 'END {printf "wall=%ds peak=%.1fGB", s, $2 / 1048576}' "$build/$unit.flow.usage")
    local results
    results=$("${flow[@]}" "${args[@]}" print-RESULTS_DIR | sed -n 's/^RESULTS_DIR: //p')
    if [ "$results/4_1_pre_repair_hold_setup.odb" -nt "$results/3_place.odb" ]; then
      COU_REPORT="$report.cts_tree" COU_SDC="$repo/syn/constraint.sdc" \
        "${flow[@]}" "${args[@]}" run RUN_SCRIPT="$repo/syn/cts_tree.tcl" \
        RUN_LOG_NAME_STEM=cou_cts_tree > "$build/$unit.cts_tree.log" 2>&1 || true
    fi
    if [ "$flow_status" -ne 0 ]; then
      printf '%-15s FAIL flow (error or %d s limit), see %s %s\n' "$unit" "$limit" "$log" "$usage" > "$verdict"
      return 1
    fi
  fi

  if ! COU_REPORT="$report" COU_SDC="$repo/syn/constraint.sdc" \
       "${flow[@]}" "${args[@]}" run RUN_SCRIPT="$repo/syn/pnr_check.tcl" \
       RUN_LOG_NAME_STEM=cou_pnr_check > "$build/$unit.check.log" 2>&1 \
     || [ ! -s "$report" ]; then
    printf '%-15s FAIL check, see %s\n' "$unit" "$build/$unit.check.log" > "$verdict"
    return 1
  fi

  # Every field must be present and pass
  local line key value result=PASS
  line=$(cat "$report")
  for key in unrouted drc setup_WC hold_WC setup_BC hold_BC; do
    value=$(sed -n "s/.*\b$key=\([^ ]*\).*/\1/p" <<< "$line")
    case "$key:$value" in
      unrouted:0 | drc:0) ;;
      setup_*:[0-9]* | hold_*:[0-9]*) ;;
      *) result="FAIL($key=${value:-absent})" ;;
    esac
  done
  printf '%-15s %s %s %s\n' "$unit" "$result" "$line" "$usage" > "$verdict"
  [ "$result" = PASS ]
}

# -----------------------------------------------------------------------------
# All units
# -----------------------------------------------------------------------------
# A large unit peaks at 7 to 11 GB in detailed routing, so two never run
# at once. Two did, beside other builds, and the kernel stopped one when the
# machine ran out of memory.
large=" $("${flow[@]}" print-COU_LARGE_UNITS | sed -n 's/^COU_LARGE_UNITS: //p') "
large_job=""
for unit in "${units[@]}"; do
  rm -f "$build/$unit.verdict"
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ] \
     || { [[ "$large" == *" $unit "* ]] && [ -n "$large_job" ] && kill -0 "$large_job" 2> /dev/null; }; do
    wait -n || true
  done
  echo "pnr: $unit"
  { layout "$unit" || true; cat "$build/$unit.verdict" 2> /dev/null; } &
  if [[ "$large" == *" $unit "* ]]; then
    large_job=$!
  fi
done
wait

# A unit without a verdict did not finish its script. The summary keeps
# the verdicts of units laid out by earlier runs in the same folder.
status=0
for unit in "${units[@]}"; do
  if [ ! -s "$build/$unit.verdict" ]; then
    printf '%-15s FAIL no result\n' "$unit" > "$build/$unit.verdict"
  fi
  if ! grep -q "^$unit  *PASS " "$build/$unit.verdict"; then
    status=1
  fi
done
cat "$build"/*.verdict > "$build/summary.txt"
echo
cat "$build/summary.txt"
exit "$status"
