#!/usr/bin/env bash
# =============================================================================
# pnr.sh : ASAP7 layout of units and the routed checks
# =============================================================================

# Usage: syn/pnr.sh BUILD_DIR [UNIT ...]
# Each unit runs the stock flow from syn/config.mk and syn/constraint.sdc to
# the final report, then pnr_check.tcl. Exit status 1 means a unit failed
# the flow or a check: an unrouted net, a router DRC violation, a negative
# setup or hold slack at either corner, or a missing result.

set -euo pipefail

repo=$(cd "$(dirname "$0")/.." && pwd)
build=$(realpath -m "${1:?usage: syn/pnr.sh BUILD_DIR [UNIT ...]}")
shift
units=("$@")
if [ ${#units[@]} -eq 0 ]; then
  units=(cou_cmd_arb cou_refresh cou_apb_cdc cou_addr_map cou_regs cou_timing cou_rdpath)
fi

: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow folder}"

export TMPDIR=/tmp
export NUM_CORES=${NUM_CORES:-3}
limit=${PNR_TIME_LIMIT:-10800}

flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$repo/syn/config.mk" WORK_HOME="$build/orfs")
mkdir -p "$build"
summary="$build/summary.txt"
touch "$summary"
status=0

for unit in "${units[@]}"; do
  log="$build/$unit.flow.log"
  report="$build/$unit.check"
  echo "pnr: $unit"
  rm -f "$report" "$report.paths" "$report.tree"
  sed -i "/^$unit /d" "$summary"

  if ! timeout "$limit" "${flow[@]}" DESIGN_NAME="$unit" > "$log" 2>&1; then
    printf '%-14s FAIL flow, see %s\n' "$unit" "$log" | tee -a "$summary"
    status=1
    continue
  fi

  if ! COU_REPORT="$report" COU_SDC="$repo/syn/constraint.sdc" \
       "${flow[@]}" DESIGN_NAME="$unit" run RUN_SCRIPT="$repo/syn/pnr_check.tcl" \
       RUN_LOG_NAME_STEM=cou_pnr_check > "$build/$unit.check.log" 2>&1 \
     || [ ! -s "$report" ]; then
    printf '%-14s FAIL check, see %s\n' "$unit" "$build/$unit.check.log" | tee -a "$summary"
    status=1
    continue
  fi

  # Every field must be present and pass
  line=$(cat "$report")
  verdict=PASS
  for key in unrouted drc setup_WC hold_WC setup_BC hold_BC; do
    value=$(sed -n "s/.*\b$key=\([^ ]*\).*/\1/p" <<< "$line")
    case "$key:$value" in
      unrouted:0 | drc:0) ;;
      setup_*:[0-9]* | hold_*:[0-9]*) ;;
      *) verdict="FAIL($key=${value:-absent})" ;;
    esac
  done
  if [ "$verdict" != PASS ]; then
    status=1
  fi
  printf '%-14s %s %s\n' "$unit" "$verdict" "$line" | tee -a "$summary"
done

exit "$status"
