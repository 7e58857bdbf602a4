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
  period_t                           phase_r;
  logic        [NUM_PC-1:0]          due;
  logic        [NUM_PC-1:0]          pending_r;
  budget_t     [NUM_PC-1:0]          credit_r;
  logic        [NUM_PC-1:0]          affordable;
  logic        [NUM_PC-1:0]          round_idle;
  logic        [NUM_PC-1:0]          round_start;
  logic        [NUM_PC-1:0][1:0]     need;

  assign due[0] = i_enable && (phase_r == '0);
  assign due[1] = i_enable && (phase_r == (i_period >> 1));

  always_comb begin
    for (int pc = 0; pc < NUM_PC; pc++) begin
      need[pc]        = (o_op[pc].kind == OP_WRITE_READ) ? 2'd2 : 2'd1;
      affordable[pc]  = i_shadow[pc] || (credit_r[pc] >= budget_t'(need[pc]));
      round_start[pc] = pending_r[pc] && round_idle[pc];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_enable) begin
      phase_r   <= '0;
      pending_r <= '0;
      credit_r  <= '0;
    end else begin
      phase_r <= (phase_r >= i_period - period_t'(1)) ? '0 : phase_r + period_t'(1);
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
  logic        [NUM_PC-1:0] slot_grant;
  logic        [NUM_PC-1:0] look_dir;
  dq_t         [NUM_PC-1:0] look_index;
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
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_enable    (i_enable),
        .i_start     (round_start[pc]),
        .o_idle      (round_idle[pc]),
        .i_affordable(affordable[pc]),
        .i_inflight  (i_inflight[pc]),
        .o_op_valid  (o_op_valid[pc]),
        .o_op        (o_op[pc]),
        .i_op_ready  (i_op_ready[pc]),
        .i_op_done   (i_op_done[pc]),
        .i_pass      (i_pass[pc]),
        .o_slot_req  (slot_req[pc]),
        .i_slot_grant(slot_grant[pc]),
        .o_look_dir  (look_dir[pc]),
        .o_look_index(look_index[pc]),
        .i_look_tap  (i_look_tap),
        .i_look_low  (i_look_low),
        .i_look_high (i_look_high),
        .o_ctl_valid (ctl_valid[pc]),
        .o_ctl_sel   (ctl_sel[pc]),
        .o_ctl_value (ctl_value[pc]),
        .o_update    (update[pc]),
        .o_store_we  (store_we[pc]),
        .o_store_tap (store_tap[pc]),
        .o_store_low (store_low[pc]),
        .o_store_high(store_high[pc]),
        .o_hold      (o_hold[pc])
    );
  end

  // ===========================================================================
  // PHY control and lookup slot
  // ===========================================================================
  // One bit is looked up and written per cycle, with at most one PHY control
  // update. The rounds take turns when both want the slot.
  logic turn_r;
  logic slot_pc;

  assign slot_pc = (slot_req == 2'b11) ? turn_r : slot_req[1];
  assign slot_grant[0] = slot_req[0] && !slot_pc;
  assign slot_grant[1] = slot_req[1] && slot_pc;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      turn_r <= 1'b0;
    end else if (slot_req == 2'b11) begin
      turn_r <= !turn_r;
    end
  end

  assign o_look_pc    = slot_pc;
  assign o_look_dir   = look_dir[slot_pc];
  assign o_look_index = look_index[slot_pc];

  always_comb begin
    o_phyctl       = '0;
    o_phyctl.valid = ctl_valid[slot_pc] && slot_grant[slot_pc];
    o_phyctl.pc    = slot_pc;
    o_phyctl.sel   = ctl_sel[slot_pc];
    o_phyctl.index = PHYCTL_INDEX_W'(look_index[slot_pc]);
    o_phyctl.value = PHYCTL_VALUE_W'(ctl_value[slot_pc]);
  end

  assign o_tap_we     = store_we[slot_pc] && slot_grant[slot_pc];
  assign o_tap_pc     = slot_pc;
  assign o_tap_dir    = look_dir[slot_pc];
  assign o_tap_index  = look_index[slot_pc];
  assign o_tap_value  = store_tap[slot_pc];
  assign o_tap_low    = store_low[slot_pc];
  assign o_tap_high   = store_high[slot_pc];
  assign o_update_inc = update[slot_pc] && slot_grant[slot_pc];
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

  // One tap at most, and a moved tap reaches the PHY in the same cycle
  a_one_tap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tap_we |-> (o_tap_value == i_look_tap)
              || ((o_tap_value == i_look_tap + tap_t'(1)) && (i_look_tap != TAP_TOP))
              || ((o_tap_value == i_look_tap - tap_t'(1)) && (i_look_tap != '0)));

  a_moved_tap_to_phy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tap_we && (o_tap_value != i_look_tap) |-> o_update_inc && o_phyctl.valid
      && (o_phyctl.sel inside {PHYCTL_RD_MAIN, PHYCTL_WR_MAIN})
      && (PHYCTL_VALUE_W'(o_tap_value) == o_phyctl.value));

  a_one_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(slot_grant));

  for (genvar pc = 0; pc < NUM_PC; pc++) begin : g_assert
    a_op_needs_credit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_op_valid[pc] |-> i_shadow[pc] || credit_r[pc] >= budget_t'(need[pc]));
  end
`endif

endmodule
