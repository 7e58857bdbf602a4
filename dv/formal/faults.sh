#!/usr/bin/env bash
# =============================================================================
# faults.sh : show that each proof fails on its planted fault
# =============================================================================

set -u

if [ $# -lt 1 ]; then
  echo "usage: $0 BUILD_DIR [ID ...]" >&2
  exit 2
fi

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
mkdir -p "$1" || exit 1
build=$(cd "$1" && pwd)
shift
only=" $* "
status=0

export TMPDIR=/tmp

# -----------------------------------------------------------------------------
# Deliberate test bugs
# -----------------------------------------------------------------------------
# Each row, separated by ~: id, file, original line, faulty line, proof,
# engine and depth for the faulty run. The timing fault needs a trace past
# the 320-cycle recovery after reset, so its run uses abc bmc3 at that depth.
# The QoS fault only shows once the watched requester has gone into debt on a
# row admission before it is armed, so its run goes deeper than the proof.
# The row generator faults run on the eight-column build of the proofs, so a
# whole sequence fits in a short run.
faults=(
  "F1~rtl/cou_timing_pkg.sv~return (offset > sum_t'(CYCLE_TCK)) ? offset - sum_t'(CYCLE_TCK) : '0;~return (offset > sum_t'(CYCLE_TCK + 1)) ? offset - sum_t'(CYCLE_TCK + 1) : '0;~fv_timing_rtp~abc bmc3~340"
  "F2~rtl/cou_addr_map.sv~assign a_in_range = (bank_a >= i_partition.bank_lo) && (bank_a <= i_partition.bank_hi);~assign a_in_range = (bank_a >= i_partition.bank_lo);~fv_addr_map~smtbmc yices~3"
  "F3~rtl/cou_addr_map.sv~assign a_in_range = (bank_a >= i_partition.bank_lo) && (bank_a <= i_partition.bank_hi);~assign a_in_range = (bank_a >= i_partition.bank_lo);~fv_firewall~abc bmc3~8"
  "F4~rtl/cou_qos_deficit.sv~charge[r][pc] = weighted[r] && i_grant[pc][r];~charge[r][pc] = weighted[r] && i_grant[pc][r] && i_head_row[pc][r];~fv_qos~abc bmc3~34"
  "F5~rtl/cou_col_sched.sv~end else if (col_granted || !col_offer_r.valid || block_r[col_offer_r.bank]) begin~end else if (!col_offer_r.valid || block_r[col_offer_r.bank]) begin~fv_col_sched~abc bmc3~8"
  "F10~rtl/cou_row_gen.sv~last      = (idx[IDX_W-1:1] == '1);~last      = (idx == '1);~fv_row_gen_small~abc bmc3~24"
  "F11~rtl/cou_row_gen_queue.sv~head[e] = !(|(valid_r & older_r[e] & same_vba[e]));~head[e] = 1'b1;~fv_row_gen_small~abc bmc3~24"
  "F13~rtl/cou_row_gen_queue.sv~valid_r[e]  <= 1'b0;~valid_r[e]  <= 1'b1;~fv_row_gen_small~abc bmc3~24"
)

# -----------------------------------------------------------------------------
# One fault on a copy
# -----------------------------------------------------------------------------
run_fault() {
  local id file old new proof engine depth copy count result step
  IFS='~' read -r id file old new proof engine depth <<< "$1"
  copy=$build/$id
  rm -rf "$copy"
  mkdir -p "$copy/dv"
  cp -r "$root/rtl" "$copy/rtl"
  cp -r "$root/dv/formal" "$copy/dv/formal"

  count=$(grep -cF -- "$old" "$copy/$file")
  if [ "$count" != 1 ]; then
    echo "ERROR $id: original line found $count times in $file"
    return 1
  fi
  OLD=$old NEW=$new python3 - "$copy/$file" <<'PY' || return 1
import os, sys
path = sys.argv[1]
text = open(path).read()
open(path, "w").write(text.replace(os.environ["OLD"], os.environ["NEW"], 1))
PY

  sed -i -e "s/^mode .*/mode bmc/" -e "/^depth /d" -e "s/^mode bmc$/mode bmc\ndepth $depth/" \
    -e "/^\[engines\]/{n;s/.*/$engine/}" "$copy/dv/formal/$proof.sby"
  # The engine's verdict counts. Writing the trace afterwards can take long on
  # the larger units, so the run is cut off after 15 minutes.
  (cd "$copy/dv/formal" && timeout 900 sby -f -d "$copy/run" "$proof.sby") > "$copy/run.log" 2>&1

  result=$(sed -n 's/.*DONE (\([A-Z]*\), rc=.*/\1/p' "$copy/run.log" | tail -1)
  if grep -q 'Status returned by engine: FAIL' "$copy/run.log"; then
    result=FAIL
  fi
  step=$(sed -n 's/.*was asserted in frame \([0-9]*\).*/\1/p; s/.*failed assertion.* step \([0-9]*\).*/\1/p' \
    "$copy/run.log" | head -1)
  if [ "$result" = FAIL ]; then
    printf 'CAUGHT %s  %-13s %-13s counterexample at step %s\n' "$id" "$proof" "$file" "${step:-?}"
    return 0
  fi
  printf 'MISSED %s  %-13s %-13s %s (log %s)\n' "$id" "$proof" "$file" "${result:-no result}" \
    "$copy/run.log"
  return 1
}

for fault in "${faults[@]}"; do
  if [ "$only" != "  " ] && [[ $only != *" ${fault%%~*} "* ]]; then
    continue
  fi
  run_fault "$fault" || status=1
done

exit $status
