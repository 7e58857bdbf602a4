#!/usr/bin/env bash
# =============================================================================
# netlist_top.sh : top-level test with one unit's routed netlist
# =============================================================================

# Usage: syn/netlist_top.sh BUILD_DIR UNIT [TEST [SEED]]
# Builds the core group of the top-level testbench with the routed netlist
# of UNIT (from syn/pnr.sh, BUILD_DIR/orfs) in place of its RTL module, and
# runs one test, smoke by default, against the platform's RVT cell models.

set -euo pipefail

repo=$(cd "$(dirname "$0")/.." && pwd)
build=$(realpath -m "${1:?usage: syn/netlist_top.sh BUILD_DIR UNIT [TEST [SEED]]}")
unit=${2:?usage: syn/netlist_top.sh BUILD_DIR UNIT [TEST [SEED]]}
test=${3:-smoke}
seed=${4:-1}

: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow folder}"

netlist="$build/orfs/results/asap7/courante/$unit/6_final.v"
cells="$FLOW_HOME/platforms/asap7/verilog/stdcell"
work="$build/netlist-top-$unit"
if [ ! -s "$netlist" ]; then
  echo "netlist_top: no routed netlist $netlist" >&2
  exit 1
fi
mkdir -p "$work"

# File list with the unit's RTL replaced by its netlist
{
  grep -v "^rtl/$unit\.sv\$" "$repo/rtl/cou_hbmc.f"
  echo "$netlist"
  ls "$cells"/*RVT*.v
  echo "$cells/empty.v"
  sed 1d "$repo/dv/tb/tb.f"
} > "$work/files.f"
if ! grep -q "^rtl/$unit\.sv\$" "$repo/rtl/cou_hbmc.f"; then
  echo "netlist_top: rtl/$unit.sv is not in rtl/cou_hbmc.f" >&2
  exit 1
fi

skip=""
for group in ext row train; do
  skip="$skip +define+COU_SKIP_${group^^}"
done

# The tests read the coverage monitors bound into the design
cover=""
if [ -d "$repo/dv/cov" ]; then
  cover="-f dv/cov/cou_cov.f"
fi

cd "$repo"
# shellcheck disable=SC2086
verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-initial unique --x-assign unique -O2 -j "${JOBS:-2}" $skip \
  -f "$work/files.f" $cover --top-module tb_top --Mdir "$work/obj" -o sim > "$work/build.log" 2>&1 \
  || { tail -30 "$work/build.log"; exit 1; }

# The RTL module must be gone from the build
if grep -q "rtl/$unit\.sv" "$work/obj"/*.d 2> /dev/null; then
  echo "netlist_top: the build still reads rtl/$unit.sv" >&2
  exit 1
fi

log="$work/$test.$seed.log"
rc=0
timeout 1800 "$work/obj/sim" +TEST="$test" +verilator+seed+"$seed" +verilator+rand+reset+2 > "$log" 2>&1 || rc=$?
if [ "$rc" -eq 0 ] && grep -q "TEST PASSED" "$log"; then
  echo "netlist_top: $unit netlist, $test:$seed PASS"
else
  echo "netlist_top: $unit netlist, $test:$seed FAIL (exit $rc), see $log"
  exit 1
fi
