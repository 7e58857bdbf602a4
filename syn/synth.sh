#!/usr/bin/env bash
# =============================================================================
# synth.sh : ASAP7 synthesis and setup timing per top
# =============================================================================

# Usage: syn/synth.sh BUILD_DIR [TOP ...]
# Tops run SYNTH_JOBS at a time, each under its own time limit. Exit status
# 1 means a top was not synthesized or timed, and 2 that a judged path class
# has a negative slack.

set -euo pipefail

repo=$(cd "$(dirname "$0")/.." && pwd)
build=$(realpath -m "${1:?usage: syn/synth.sh BUILD_DIR [TOP ...]}")
shift
tops=("$@")
if [ ${#tops[@]} -eq 0 ]; then
  tops=(cou_hbmc cou_col_sched cou_axi_port cou_hbmc_cmd cou_wbuf cou_rdpath cou_qos_arb cou_timing cou_regs cou_cmd_arb)
fi

: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow folder}"

# Yosys's abc hangs with a long TMPDIR. Yosys runs on one thread (see the
# Makefile), so each top takes about one core.
export TMPDIR=/tmp
export NUM_CORES=${NUM_CORES:-1}
export YOSYS_MAX_THREADS=${YOSYS_MAX_THREADS:-1}
jobs=${SYNTH_JOBS:-4}

# Time limit of each step (synthesis, then timing) in seconds. Yosys has
# taken from 35 minutes to over three hours on the whole design, and
# OpenSTA over an hour on cou_axi_port, depending on the machine's load.
time_limit() {
  case $1 in
    cou_hbmc) echo "${SYNTH_TIME_LIMIT_TOP:-14400}" ;;
    *) echo "${SYNTH_TIME_LIMIT:-7200}" ;;
  esac
}

flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$repo/syn/config.mk" WORK_HOME="$build/orfs")
mkdir -p "$build"
summary="$build/summary.txt"

design_args() {
  if [ "$1" = cou_hbmc_cmd ]; then
    echo "DESIGN_NAME=cou_hbmc FLOW_VARIANT=cou_hbmc_cmd"
  else
    echo "DESIGN_NAME=$1"
  fi
}

flow_var() {
  "${flow[@]}" $(design_args "$1") "print-$2" | sed -n "s/^$2: //p"
}

# cou_hbmc_cmd is cou_hbmc with the large units black-boxed. It times the
# command path through cou_cmd_arb, cou_timing and cou_phy_if as wired in
# the pseudo-channel back end.
black_boxes="cou_axi_port cou_qos_arb cou_col_sched cou_wbuf cou_rdpath cou_regs"

# -----------------------------------------------------------------------------
# One top
# -----------------------------------------------------------------------------
# Writes the top's summary lines to TOP.summary_lines and returns the status.
synth_top() {
  local top=$1
  local log="$build/$top.synth.log"
  local report="$build/$top.timing"
  local lines="$build/$top.summary_lines"
  local limit
  limit=$(time_limit "$top")
  local status=0
  : > "$lines"

  # Synthesis
  local design=${top%_cmd}
  local results reports libs netlist
  results=$(flow_var "$top" RESULTS_DIR)
  reports=$(flow_var "$top" REPORTS_DIR)
  libs=$(flow_var "$top" LIB_FILES)
  netlist="$results/1_2_yosys.v"
  if [ -z "$results" ] || [ -z "$reports" ] || [ -z "$libs" ]; then
    printf '%-14s FAIL flow variables\n' "$top" >> "$lines"
    return 1
  fi

  # The composite stops at the Yosys netlist, because OpenROAD can't read
  # the parameters that Yosys writes on black-box instances.
  local boxes="" target=synth
  if [ "$top" = cou_hbmc_cmd ]; then
    boxes=$black_boxes
    target=$netlist
  fi

  local start=$SECONDS
  if ! SYNTH_BLACKBOXES="$boxes" /usr/bin/time -f '%e %M' -o "$build/$top.synth.usage" \
       timeout "$limit" "${flow[@]}" $(design_args "$top") "$target" > "$log" 2>&1; then
    printf '%-14s FAIL synthesis (error or %d s limit), see %s\n' "$top" "$limit" "$log" >> "$lines"
    return 1
  fi
  local synth_time=$((SECONDS - start))
  local synth_mem
  synth_mem=$(awk 'END {printf "%.1f", $2 / 1048576}' "$build/$top.synth.usage")

  # Black-box parameters removed for OpenSTA
  if [ -n "$boxes" ]; then
    perl -0pe 's/\n(\s+cou_\w+) #\(\n.*?\n\s+\) (\\?\S+\s+\()/\n$1 $2/gs' "$netlist" > "$build/$top.v"
    netlist="$build/$top.v"
  fi

  # Cell count and area from the Yosys statistics
  local cells area
  cells=$(awk '/^ *[0-9]+ +[0-9.eE+-]+ +cells$/ {n = $1} END {print n}' "$reports/synth_stat.txt")
  area=$(awk '/Chip area for (top )?module/ {a = $NF} END {print a}' "$reports/synth_stat.txt")

  # Cells, flops and area per instance, two levels down, from the netlist.
  # The full design goes one level further to reach the parts of the units
  # in the pseudo-channel back end. A top with black boxes has no complete
  # netlist to count.
  local depth=2
  if [ "$design" = cou_hbmc ]; then
    depth=3
  fi
  if [ -z "$boxes" ] && ! python3 "$repo/syn/unit_table.py" "$netlist" "$design" "$depth" $libs > "$build/$top.cells" 2> "$build/$top.cells.log"; then
    printf '%-14s FAIL cell table, see %s\n' "$top" "$build/$top.cells.log" >> "$lines"
    status=1
  fi

  # Timing
  rm -f "$report.summary" "$report.units" "$report.failing"
  start=$SECONDS
  if ! COU_TOP="$design" COU_BLACK_BOXES="$boxes" COU_NETLIST="$netlist" COU_LIBS="$libs" \
       COU_SDC="$repo/syn/constraint.sdc" COU_REPORT="$report" \
       /usr/bin/time -f '%e %M' -o "$build/$top.sta.usage" \
       timeout "$limit" sta -no_init -exit "$repo/syn/report_timing.tcl" > "$build/$top.sta.log" 2>&1 \
     || [ "$(wc -l < "$report.summary" 2> /dev/null || echo 0)" -ne 5 ]; then
    printf '%-14s FAIL timing (error or %d s limit), see %s\n' "$top" "$limit" "$build/$top.sta.log" >> "$lines"
    return 1
  fi
  local sta_time=$((SECONDS - start))
  local sta_mem
  sta_mem=$(awk 'END {printf "%.1f", $2 / 1048576}' "$build/$top.sta.usage")

  local class slack fails path judged
  while read -r class slack fails path; do
    printf '%-14s %8s %10s  %-10s %10s %6s  %s\n' "$top" "${cells:-?}" "${area:-?}" "$class" "$slack" "$fails" "$path" >> "$lines"
    # A unit's feed-through paths have no budget left after the two port
    # delays, so in_to_out is judged only in the run of the full design,
    # where it is a path between the block's own ports. The reset fans out
    # unbuffered until placement and is not judged.
    judged=1
    if [ "$class" = reset ] || { [ "$class" = in_to_out ] && [ "$design" != cou_hbmc ]; }; then
      judged=0
    fi
    if [[ "$slack" == -* ]] && [ "$judged" -eq 1 ] && [ "$status" -eq 0 ]; then
      status=2
    fi
  done < "$report.summary"

  if [ -f "$report.units" ]; then
    sed "s/^/$top by unit: /" "$report.units" >> "$lines"
  fi
  if [ -s "$report.failing" ]; then
    printf '%-14s failing endpoints listed in %s\n' "$top" "$report.failing" >> "$lines"
  fi
  printf '%-14s synthesis %d s %s GB, timing %d s %s GB\n' "$top" "$synth_time" "$synth_mem" "$sta_time" "$sta_mem" >> "$lines"
  return "$status"
}

# -----------------------------------------------------------------------------
# All tops
# -----------------------------------------------------------------------------
run_top() {
  local top=$1 status=0
  echo "synth: $top"
  synth_top "$top" || status=$?
  echo "$status" > "$build/$top.status"
  echo "synth: $top done, status $status"
}

for top in "${tops[@]}"; do
  rm -f "$build/$top.status"
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n || true
  done
  run_top "$top" &
done
wait

# A top without a status did not finish its script
status=0
printf '%-14s %8s %10s  %-10s %10s %6s  %s\n' top cells area_um2 class slack_ps fails path > "$summary"
for top in "${tops[@]}"; do
  top_status=$(cat "$build/$top.status" 2> /dev/null || echo 1)
  if [ -s "$build/$top.summary_lines" ]; then
    cat "$build/$top.summary_lines" >> "$summary"
  else
    printf '%-14s FAIL no result\n' "$top" >> "$summary"
    top_status=1
  fi
  if [ "$top_status" -eq 1 ] || { [ "$top_status" -eq 2 ] && [ "$status" -eq 0 ]; }; then
    status=$top_status
  fi
done

for top in "${tops[@]}"; do
  if [ -s "$build/$top.cells" ]; then
    printf '\n%s cells, flops and area per instance\n' "$top" >> "$summary"
    cat "$build/$top.cells" >> "$summary"
  fi
done

cat "$summary"
exit "$status"
