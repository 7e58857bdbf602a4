#!/usr/bin/env bash
# =============================================================================
# synth.sh : ASAP7 synthesis and setup timing per top
# =============================================================================

# Usage: syn/synth.sh BUILD_DIR [TOP ...]
# Exit status 1 means a top was not synthesized or timed, and 2 that a
# judged path class has a negative slack.

set -euo pipefail

repo=$(cd "$(dirname "$0")/.." && pwd)
build=$(realpath -m "${1:?usage: syn/synth.sh BUILD_DIR [TOP ...]}")
shift
tops=("$@")
if [ ${#tops[@]} -eq 0 ]; then
  tops=(cou_col_sched cou_qos_arb cou_timing cou_cmd_arb cou_axi_port cou_wbuf cou_rdpath cou_regs cou_hbmc_cmd cou_hbmc)
fi

: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow folder}"

# Yosys's abc hangs with a long TMPDIR.
export TMPDIR=/tmp
export NUM_CORES=${NUM_CORES:-2}
limit=${SYNTH_TIME_LIMIT:-3600}

flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$repo/syn/config.mk" WORK_HOME="$build/orfs")
mkdir -p "$build"
summary="$build/summary.txt"
status=0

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

printf '%-14s %8s %10s  %-10s %10s %6s  %s\n' top cells area_um2 class slack_ps fails path > "$summary"

for top in "${tops[@]}"; do
  log="$build/$top.synth.log"
  report="$build/$top.timing"
  echo "synth: $top"

  # Synthesis
  design=${top%_cmd}
  results=$(flow_var "$top" RESULTS_DIR)
  reports=$(flow_var "$top" REPORTS_DIR)
  libs=$(flow_var "$top" LIB_FILES)
  netlist="$results/1_2_yosys.v"

  # The composite stops at the Yosys netlist, because OpenROAD can't read
  # the parameters that Yosys writes on black-box instances.
  boxes=""
  target=synth
  if [ "$top" = cou_hbmc_cmd ]; then
    boxes=$black_boxes
    target=$netlist
  fi

  if ! SYNTH_BLACKBOXES="$boxes" timeout "$limit" "${flow[@]}" $(design_args "$top") "$target" > "$log" 2>&1; then
    printf '%-14s FAIL synthesis, see %s\n' "$top" "$log" >> "$summary"
    status=1
    continue
  fi

  # Black-box parameters removed for OpenSTA
  if [ -n "$boxes" ]; then
    perl -0pe 's/\n(\s+cou_\w+) #\(\n.*?\n\s+\) (\\?\S+\s+\()/\n$1 $2/gs' "$netlist" > "$build/$top.v"
    netlist="$build/$top.v"
  fi

  # Cell count and area from the Yosys statistics
  cells=$(awk '/^ *[0-9]+ +[0-9.eE+-]+ +cells$/ {n = $1} END {print n}' "$reports/synth_stat.txt")
  area=$(awk '/Chip area for (top )?module/ {a = $NF} END {print a}' "$reports/synth_stat.txt")

  # Cells, flops and area per instance, two levels down, from the netlist.
  # The full design goes one level further to reach the parts of the units
  # in the pseudo-channel back end. A top with black boxes has no complete
  # netlist to count.
  depth=2
  if [ "$design" = cou_hbmc ]; then
    depth=3
  fi
  if [ -z "$boxes" ] && ! python3 "$repo/syn/unit_table.py" "$netlist" "$design" "$depth" $libs > "$build/$top.cells" 2> "$build/$top.cells.log"; then
    printf '%-14s FAIL cell table, see %s\n' "$top" "$build/$top.cells.log" >> "$summary"
    status=1
  fi

  # Timing
  rm -f "$report.summary" "$report.units" "$report.failing"
  if ! COU_TOP="$design" COU_BLACK_BOXES="$boxes" COU_NETLIST="$netlist" COU_LIBS="$libs" \
       COU_SDC="$repo/syn/constraint.sdc" COU_REPORT="$report" \
       timeout "$limit" sta -no_init -exit "$repo/syn/report_timing.tcl" > "$build/$top.sta.log" 2>&1 \
     || [ "$(wc -l < "$report.summary" 2> /dev/null || echo 0)" -ne 5 ]; then
    printf '%-14s FAIL timing, see %s\n' "$top" "$build/$top.sta.log" >> "$summary"
    status=1
    continue
  fi

  while read -r class slack fails path; do
    printf '%-14s %8s %10s  %-10s %10s %6s  %s\n' "$top" "${cells:-?}" "${area:-?}" "$class" "$slack" "$fails" "$path" >> "$summary"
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
    sed "s/^/$top by unit: /" "$report.units" >> "$summary"
  fi
  if [ -s "$report.failing" ]; then
    printf '%-14s failing endpoints listed in %s\n' "$top" "$report.failing" >> "$summary"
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
