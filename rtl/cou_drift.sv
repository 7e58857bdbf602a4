// =============================================================================
// cou_drift.sv : read and write eye drift tracker
// =============================================================================

module cou_drift
  import cou_pkg::*;
  import cou_maint_pkg::*;
#(
    // Bits probed per pseudo-channel, reduced only in the formal harness
    parameter int NUM_BITS = DQ_BITS
) (

    input logic i_clk,
    input logic i_rst_n,

    // Configuration
    input logic                      i_enable,
    input logic [DRIFT_PERIOD_W-1:0] i_period,
    input logic [DRIFT_BUDGET_W-1:0] i_budget,

    // Back-end state per pseudo-channel
    input logic [NUM_PC-1:0] i_shadow,
    input logic [NUM_PC-1:0] i_inflight,

    // Maintenance operations per pseudo-channel
    output logic      [NUM_PC-1:0] o_op_valid,
    output maint_op_t [NUM_PC-1:0] o_op,
    input  logic      [NUM_PC-1:0] i_op_ready,
    input  logic      [NUM_PC-1:0] i_op_done,
    input  dq_mask_t  [NUM_PC-1:0] i_pass,

    // PHY control, taken whenever valid
    output phyctl_t o_phyctl,

    // Trained windows and main taps
    output logic o_look_pc,
    output logic o_look_dir,
    output dq_t  o_look_index,
    input  tap_t i_look_tap,
    input  tap_t i_look_low,
    input  tap_t i_look_high,
    output logic o_tap_we,
    output logic o_tap_pc,
    output logic o_tap_dir,
    output dq_t  o_tap_index,
    output tap_t o_tap_value,
    output tap_t o_tap_low,
    output tap_t o_tap_high,

    // Status
    output logic [NUM_PC-1:0] o_hold,
    output logic              o_busy,
    output logic              o_update_inc
);

  localparam tap_t TAP_TOP = tap_t'(NUM_TAPS - 1);

  typedef logic [DRIFT_PERIOD_W-1:0] period_t;
  typedef logic [DRIFT_BUDGET_W-1:0] budget_t;

  // ===========================================================================
  // Round schedule
  // ===========================================================================
  // The two pseudo-channels are due half a period apart and run their rounds
  // independently, so a slow access on one never delays the other.
  period_t                   phase_r;
  period_t                   phase_nxt;
  logic    [NUM_PC-1:0]      due_r;
  logic    [NUM_PC-1:0]      due;
  logic    [NUM_PC-1:0]      pending_r;
  budget_t [NUM_PC-1:0]      credit_r;
  logic    [NUM_PC-1:0]      affordable;
  logic    [NUM_PC-1:0]      round_idle;
  logic    [NUM_PC-1:0]      round_start;
  logic    [NUM_PC-1:0][1:0] need;

  // The due compares are made on the next phase and registered, so the
  // period compare stays out of the round and slot logic. PC0 is due at phase
  // 0, which is also the reset phase.
  always_comb begin
    if (!i_enable || (phase_r >= i_period - period_t'(1))) begin
      phase_nxt = '0;
    end else begin
      phase_nxt = phase_r + period_t'(1);
    end
  end

  assign due = due_r & {NUM_PC{i_enable}};

  always_comb begin
    for (int pc = 0; pc < NUM_PC; pc++) begin
      need[pc]        = (o_op[pc].kind == OP_WRITE_READ) ? 2'd2 : 2'd1;
      affordable[pc]  = i_shadow[pc] || (credit_r[pc] >= budget_t'(need[pc]));
      round_start[pc] = pending_r[pc] && round_idle[pc];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= '0;
      due_r   <= NUM_PC'(1);
    end else begin
      phase_r  <= phase_nxt;
      due_r[0] <= (phase_nxt == '0);
      due_r[1] <= (phase_nxt == (i_period >> 1));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_enable) begin
      pending_r <= '0;
      credit_r  <= '0;
    end else begin
      for (int pc = 0; pc < NUM_PC; pc++) begin
        if (round_start[pc]) begin
          pending_r[pc] <= 1'b0;
        end
        if (due[pc]) begin
          pending_r[pc] <= 1'b1;
        end
        if (due[pc]) begin
          credit_r[pc] <= i_budget;
        end else if (o_op_valid[pc] && i_op_ready[pc] && !i_shadow[pc]) begin
          credit_r[pc] <= credit_r[pc] - budget_t'(need[pc]);
        end
      end
    end
  end

  // ===========================================================================
  // Rounds
  // ===========================================================================
  logic        [NUM_PC-1:0] slot_req;
  logic        [NUM_PC-1:0] step_grant;
  logic                     look_dir_r;
  dq_t                      look_index_r;
  tap_t                     look_tap_r;
  tap_t                     look_low_r;
  tap_t                     look_high_r;
  logic        [NUM_PC-1:0] look_dir;
  dq_t         [NUM_PC-1:0] look_index;
  logic        [NUM_PC-1:0] step_dir;
  dq_t         [NUM_PC-1:0] step_index;
  logic        [NUM_PC-1:0] ctl_valid;
  phyctl_sel_e [NUM_PC-1:0] ctl_sel;
  tap_t        [NUM_PC-1:0] ctl_value;
  logic        [NUM_PC-1:0] update;
  logic        [NUM_PC-1:0] store_we;
  tap_t        [NUM_PC-1:0] store_tap;
  tap_t        [NUM_PC-1:0] store_low;
  tap_t        [NUM_PC-1:0] store_high;

  for (genvar pc = 0; pc < NUM_PC; pc++) begin : g_round
    cou_drift_round #(
        .NUM_BITS(NUM_BITS)
    ) u_round (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_enable      (i_enable),
        .i_start       (round_start[pc]),
        .o_idle        (round_idle[pc]),
        .i_affordable  (affordable[pc]),
        .i_inflight    (i_inflight[pc]),
        .o_op_valid    (o_op_valid[pc]),
        .o_op          (o_op[pc]),
        .i_op_ready    (i_op_ready[pc]),
        .i_op_done     (i_op_done[pc]),
        .i_pass        (i_pass[pc]),
        .o_slot_req    (slot_req[pc]),
        .i_step        (step_grant[pc]),
        .i_looked_dir  (look_dir_r),
        .i_looked_index(look_index_r),
        .o_look_dir    (look_dir[pc]),
        .o_look_index  (look_index[pc]),
        .i_look_tap    (look_tap_r),
        .i_look_low    (look_low_r),
        .i_look_high   (look_high_r),
        .o_step_dir    (step_dir[pc]),
        .o_step_index  (step_index[pc]),
        .o_ctl_valid   (ctl_valid[pc]),
        .o_ctl_sel     (ctl_sel[pc]),
        .o_ctl_value   (ctl_value[pc]),
        .o_update      (update[pc]),
        .o_store_we    (store_we[pc]),
        .o_store_tap   (store_tap[pc]),
        .o_store_low   (store_low[pc]),
        .o_store_high  (store_high[pc]),
        .o_hold        (o_hold[pc])
    );
  end

  // ===========================================================================
  // Lookup slot
  // ===========================================================================
  // A granted round looks up one bit, and steps and writes it in the next
  // cycle from the registered lookup. The grant uses only registered state.
  logic [NUM_PC-1:0] look_grant;
  logic              look_pc;
  logic              turn_r;
  logic [NUM_PC-1:0] step_r;
  logic              step_pc;

  assign step_grant = step_r & {NUM_PC{i_enable}};
  assign step_pc    = step_r[1];

  assign look_pc = (slot_req == 2'b11) ? turn_r : slot_req[1];
  assign look_grant[0] = slot_req[0] && !look_pc;
  assign look_grant[1] = slot_req[1] && look_pc;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      turn_r <= 1'b0;
      step_r <= '0;
    end else begin
      if (slot_req == 2'b11) begin
        turn_r <= !turn_r;
      end
      step_r <= look_grant;
    end
  end

  // Looked-up taps
  always_ff @(posedge i_clk) begin
    if (look_grant != '0) begin
      look_dir_r   <= o_look_dir;
      look_index_r <= o_look_index;
      look_tap_r   <= i_look_tap;
      look_low_r   <= i_look_low;
      look_high_r  <= i_look_high;
    end
  end

  assign o_look_pc    = look_pc;
  assign o_look_dir   = look_dir[look_pc];
  assign o_look_index = look_index[look_pc];

  // ===========================================================================
  // Step, store write and PHY control
  // ===========================================================================
  always_comb begin
    o_phyctl       = '0;
    o_phyctl.valid = ctl_valid[step_pc] && step_grant[step_pc];
    o_phyctl.pc    = step_pc;
    o_phyctl.sel   = ctl_sel[step_pc];
    o_phyctl.index = PHYCTL_INDEX_W'(step_index[step_pc]);
    o_phyctl.value = PHYCTL_VALUE_W'(ctl_value[step_pc]);
  end

  assign o_tap_we     = store_we[step_pc] && step_grant[step_pc];
  assign o_tap_pc     = step_pc;
  assign o_tap_dir    = step_dir[step_pc];
  assign o_tap_index  = step_index[step_pc];
  assign o_tap_value  = store_tap[step_pc];
  assign o_tap_low    = store_low[step_pc];
  assign o_tap_high   = store_high[step_pc];
  assign o_update_inc = update[step_pc] && step_grant[step_pc];
  assign o_busy       = (round_idle != '1);

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // No main-tap update while a burst is in flight on its pseudo-channel
  a_update_between_bursts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_phyctl.valid && (o_phyctl.sel inside {PHYCTL_RD_MAIN, PHYCTL_WR_MAIN})
      |-> !i_inflight[o_phyctl.pc]);

  // One tap at most against the tap looked up in the cycle before, and a
  // moved tap reaches the PHY in the cycle of its store write
  a_one_tap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tap_we |-> (o_tap_value == look_tap_r)
              || ((o_tap_value == look_tap_r + tap_t'(1)) && (look_tap_r != TAP_TOP))
              || ((o_tap_value == look_tap_r - tap_t'(1)) && (look_tap_r != '0)));

  a_moved_tap_to_phy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tap_we && (o_tap_value != look_tap_r) |-> o_update_inc && o_phyctl.valid
      && (o_phyctl.sel inside {PHYCTL_RD_MAIN, PHYCTL_WR_MAIN})
      && (PHYCTL_VALUE_W'(o_tap_value) == o_phyctl.value));

  a_one_look :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(look_grant));

  a_one_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(step_r));

  // A bit is never looked up in the cycle in which it is written
  a_no_stale_look :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tap_we && (look_grant != '0) |->
      (o_look_pc != o_tap_pc) || (o_look_dir != o_tap_dir) || (o_look_index != o_tap_index));

  // A written bit is the one looked up in the cycle before
  a_step_after_look :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tap_we |-> (o_tap_pc == $past(
      o_look_pc
  )) && (o_tap_dir == look_dir_r) && (o_tap_index == look_index_r));

  for (genvar pc = 0; pc < NUM_PC; pc++) begin : g_assert
    a_op_needs_credit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_op_valid[pc] |-> i_shadow[pc] || credit_r[pc] >= budget_t'(need[pc]));
  end
`endif

endmodule
