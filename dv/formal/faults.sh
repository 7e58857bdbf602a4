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

jobs=${FORMAL_JOBS:-$(nproc)}
limit=${FAULT_TIMEOUT:-900}

export TMPDIR=/tmp
export YOSYS_MAX_THREADS=1

# -----------------------------------------------------------------------------
# Deliberate test bugs
# -----------------------------------------------------------------------------
# Each row, separated by ~: id, file, original line, faulty line, proof,
# engine and depth for the faulty run. The engine "proof" keeps the proof's
# own mode and engine, which is done for the PDR proofs and the bounded
# progress run only, because a failed induction step of k-induction is no
# counterexample from reset.
faults=(
  "F1~rtl/cou_timing_pkg.sv~return (offset > sum_t'(CYCLE_TCK)) ? offset - sum_t'(CYCLE_TCK) : '0;~return (offset > sum_t'(CYCLE_TCK + 1)) ? offset - sum_t'(CYCLE_TCK + 1) : '0;~fv_timing_rtp~abc bmc3~40"
  "F2~rtl/cou_addr_map.sv~assign a_in_range = (bank_a >= i_partition.bank_lo) && (bank_a <= i_partition.bank_hi);~assign a_in_range = (bank_a >= i_partition.bank_lo);~fv_addr_map~smtbmc yices~3"
  "F3~rtl/cou_addr_map.sv~assign a_in_range = (bank_a >= i_partition.bank_lo) && (bank_a <= i_partition.bank_hi);~assign a_in_range = (bank_a >= i_partition.bank_lo);~fv_firewall~abc bmc3~8"
  "F4~rtl/cou_qos_deficit.sv~charge[r][pc] = weighted[r] && i_grant[pc][r];~charge[r][pc] = weighted[r] && i_grant[pc][r] && i_head_row[pc][r];~fv_qos_any~abc bmc3~20"
  "F5~rtl/cou_col_sched.sv~end else if (col_granted || !col_offer_r.valid || block_r[col_offer_r.bank]) begin~end else if (!col_offer_r.valid || block_r[col_offer_r.bank]) begin~fv_col_sched~abc bmc3~8"
  "F9~rtl/cou_drift.sv~rd_hit[p] = on_commit(rl_r, 1'(p), wait_nxt);~rd_hit[p] = 1'b0;~fv_drift~abc bmc3~48"
  "F10~rtl/cou_row_gen.sv~last      = (idx[IDX_W-1:1] == '1);~last      = (idx == '1);~fv_row_gen_small~abc bmc3~24"
  "F11~rtl/cou_row_gen_queue.sv~rank_nxt[e][j] = (key[e] > key[j]) || ((key[e] == key[j]) && older_r[j][e]);~rank_nxt[e][j] = (key[e] > key[j]);~fv_row_gen~abc bmc3~8"
  "F13~rtl/cou_row_gen_queue.sv~valid_r[e]  <= 1'b0;~valid_r[e]  <= 1'b1;~fv_row_gen_small~abc bmc3~24"
  "F19~rtl/cou_row_gen_queue.sv~token_take[e] = aged[e] && !(|(aged & older_r[e])) && !i_col_held[vba_r[e]];~token_take[e] = 1'b0;~fv_row_gen_live~proof~"
  "F20~rtl/cou_row_gen_queue.sv~valid_r[e]  <= 1'b0;~valid_r[e]  <= 1'b1;~fv_row_gen_live_inv~abc bmc3~16"
  "F14~rtl/cou_refresh.sv~assign forced_due = run && (owed_r > cap_r);~assign forced_due = run && (owed_r > cap_r + 1'b1);~fv_refresh~proof~"
  "F15~rtl/cou_qos_arb.sv~stopped[r]       = !i_admit_en || (i_train_active && client[r]);~stopped[r]       = !i_admit_en || client[r];~fv_qos~abc bmc3~30"
  "F16~rtl/cou_axi_port_rout.sv~pipe_resp_r <= (ctx_error_r || slot_err_r[ctx_pc_r][ctx_slot_r]) ? RESP_SLVERR : RESP_OKAY;~pipe_resp_r <= ctx_error_r ? RESP_SLVERR : RESP_OKAY;~fv_axi_rd_order~abc bmc3~14"
  "F17~rtl/cou_qos_deficit.sv~charge[r][pc] = weighted[r] && i_grant[pc][r];~charge[r][pc] = weighted[r] && i_grant[pc][r] && i_head_row[pc][r];~fv_qos_any_small~abc bmc3~20"
  "F18~rtl/cou_timing_load.sv~rrd_group      = larger(sum_t'(i_timing.t_rrds), sum_t'(i_timing.t_rrdl));~rrd_group      = sum_t'(i_timing.t_rrds);~fv_timing~abc bmc3~40"
)

# -----------------------------------------------------------------------------
# One fault on a copy
# -----------------------------------------------------------------------------
run_fault() {
  local id file old new proof engine depth copy count result step check rc
  IFS='~' read -r id file old new proof engine depth <<< "$1"
  copy=$build/$id
  rm -rf "$copy"
  mkdir -p "$copy/dv"
  cp -r "$root/rtl" "$copy/rtl"
  cp -r "$root/dv/formal" "$copy/dv/formal"

  count=$(grep -cF -- "$old" "$copy/$file")
  if [ "$count" != 1 ]; then
    printf 'ERROR  %-4s original line found %s times in %s\n' "$id" "$count" "$file"
    return 1
  fi
  OLD=$old NEW=$new python3 - "$copy/$file" <<'PY' || return 1
import os, sys
path = sys.argv[1]
text = open(path).read()
open(path, "w").write(text.replace(os.environ["OLD"], os.environ["NEW"], 1))
PY

  if [ "$engine" != proof ]; then
    sed -i -e "s/^mode .*/mode bmc/" -e "/^depth /d" -e "s/^mode bmc$/mode bmc\ndepth $depth/" \
      -e "/^\[engines\]/{n;s/.*/$engine/}" "$copy/dv/formal/$proof.sby"
  fi

  # The engine's verdict counts. Writing the trace afterwards can take long on
  # the larger units, so the run is cut off at the limit.
  (cd "$copy/dv/formal" && exec timeout -k 30 "$limit" sby -f -d "$copy/run" "$proof.sby") \
    > "$copy/run.log" 2>&1
  rc=$?

  result=$(sed -n 's/.*DONE (\([A-Z]*\), rc=.*/\1/p' "$copy/run.log" | tail -1)
  if grep -q 'Status returned by engine: FAIL' "$copy/run.log"; then
    result=FAIL
  fi
  if [ -z "$result" ] && { [ "$rc" = 124 ] || [ "$rc" = 137 ]; }; then
    result="TIMEOUT after ${limit} s"
  fi
  step=$(sed -n 's/.*was asserted in frame \([0-9]*\).*/\1/p; s/.*failed assertion.* step \([0-9]*\).*/\1/p' \
    "$copy/run.log" | head -1)
  check=$(sed -n 's/.*failed assertion.* at \([^ ]*\) step.*/\1/p; s/.*Assert failed in [^:]*: \([^ ]*\).*/\1/p' \
    "$copy/run.log" | head -1)
  if [ "$result" = FAIL ]; then
    printf 'CAUGHT %-4s %-17s %-21s counterexample at step %s (%s)\n' "$id" "$proof" \
      "$(basename "$file")" "${step:-?}" "${check:-check not named}"
    return 0
  fi
  printf 'MISSED %-4s %-17s %-21s %s (log %s)\n' "$id" "$proof" "$(basename "$file")" \
    "${result:-no result}" "$copy/run.log"
  return 1
}

# -----------------------------------------------------------------------------
# Every fault, at most FORMAL_JOBS at a time
# -----------------------------------------------------------------------------
selected=()
for fault in "${faults[@]}"; do
  if [ "$only" = "  " ] || [[ $only == *" ${fault%%~*} "* ]]; then
    selected+=("$fault")
  fi
done

running=0
for fault in "${selected[@]}"; do
  if [ "$running" -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
  id=${fault%%~*}
  run_fault "$fault" > "$build/$id.result" 2>&1 &
  running=$((running + 1))
done
wait

status=0
for fault in "${selected[@]}"; do
  id=${fault%%~*}
  cat "$build/$id.result"
  grep -q '^CAUGHT' "$build/$id.result" || status=1
done

exit $status
