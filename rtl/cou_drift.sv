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

    // Maintenance operations
    output logic      o_op_valid,
    output logic      o_op_pc,
    output maint_op_t o_op,
    input  logic      i_op_ready,
    input  logic      i_op_done,
    input  dq_mask_t  i_pass,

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

    // Status
    output logic [NUM_PC-1:0] o_hold,
    output logic              o_busy,
    output logic              o_update_inc
);

  localparam int NUM_EDGES = 4;
  localparam int HOLD_AFTER = 64;
  localparam int WAIT_W = 7;
  localparam dq_t LAST_BIT = dq_t'(NUM_BITS - 1);
  localparam tap_t TAP_TOP = tap_t'(NUM_TAPS - 1);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_SET,
    ST_OP,
    ST_WAIT,
    ST_MOVES,
    ST_UPDATE,
    ST_END
  } state_e;

  typedef logic [DRIFT_PERIOD_W-1:0] period_t;
  typedef logic [DRIFT_BUDGET_W-1:0] budget_t;

  // ===========================================================================
  // Round schedule
  // ===========================================================================
  // The two pseudo-channels are due half a period apart
  period_t                  phase_r;
  logic     [   NUM_PC-1:0] due;
  logic     [   NUM_PC-1:0] pending_r;
  budget_t  [   NUM_PC-1:0] credit_r;
  state_e                   state_r;
  logic                     pc_r;
  logic                     last_pc_r;
  logic     [          1:0] edge_r;
  dq_t                      index_r;
  logic                     dir_r;
  dq_mask_t [NUM_EDGES-1:0] pass_r;
  dq_mask_t [          1:0] up_r;
  dq_mask_t [          1:0] down_r;
  logic     [   WAIT_W-1:0] wait_r;
  logic                     round_end;
  logic                     op_take;
  logic     [          1:0] need;
  logic                     affordable;

  assign due[0] = i_enable && (phase_r == '0);
  assign due[1] = i_enable && (phase_r == (i_period >> 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_enable) begin
      phase_r   <= '0;
      pending_r <= '0;
      credit_r  <= '0;
    end else begin
      phase_r <= (phase_r >= i_period - period_t'(1)) ? '0 : phase_r + period_t'(1);
      for (int pc = 0; pc < NUM_PC; pc++) begin
        if (round_end && (pc_r == 1'(pc))) begin
          pending_r[pc] <= 1'b0;
        end
        if (due[pc]) begin
          pending_r[pc] <= 1'b1;
        end
        if (due[pc]) begin
          credit_r[pc] <= i_budget;
        end else if (op_take && (pc_r == 1'(pc)) && !i_shadow[pc]) begin
          credit_r[pc] <= credit_r[pc] - budget_t'(need);
        end
      end
    end
  end

  // ===========================================================================
  // Probes
  // ===========================================================================
  logic [TAP_W:0] high_sum;
  tap_t           probe_tap;
  logic           edge_high;

  assign edge_high = edge_r[0];
  assign high_sum = {1'b0, i_look_tap} + {1'b0, i_look_high};
  assign probe_tap  = edge_high ? (high_sum[TAP_W] ? TAP_TOP : high_sum[TAP_W-1:0])
                                : ((i_look_low > i_look_tap) ? '0 : i_look_tap - i_look_low);
  assign need = edge_r[1] ? 2'd2 : 2'd1;
  assign affordable = i_shadow[pc_r] || (credit_r[pc_r] >= budget_t'(need));
  assign op_take = o_op_valid && i_op_ready;

  always_comb begin
    o_op_valid = (state_r == ST_OP) && affordable && i_enable;
    o_op       = '0;
    if (edge_r[1]) begin
      o_op.kind = OP_WRITE_READ;
      o_op.col  = edge_high ? COL_DRIFT_WRITE_HI : COL_DRIFT_WRITE_LO;
    end else begin
      o_op.kind = OP_READ;
      o_op.col  = COL_DRIFT_READ;
    end
    o_op.two_reads    = 1'b0;
    o_op.probe        = 1'b1;
    o_op.pattern_mode = 1'b0;
  end

  assign o_op_pc = pc_r;

  // ===========================================================================
  // Main-tap updates
  // ===========================================================================
  logic move_up;
  logic move_down;
  logic move_legal;
  logic update_now;
  tap_t moved_tap;

  assign move_up    = up_r[dir_r][index_r];
  assign move_down  = down_r[dir_r][index_r];
  assign move_legal = (move_up && i_look_tap != TAP_TOP) || (move_down && i_look_tap != '0);
  assign moved_tap  = move_up ? i_look_tap + tap_t'(1) : i_look_tap - tap_t'(1);

  // The update goes out only in a cycle with no burst in flight on the channel
  assign update_now = (state_r == ST_UPDATE) && move_legal && !i_inflight[pc_r] && i_enable;

  // ===========================================================================
  // Round sequence
  // ===========================================================================
  logic advance;

  assign advance   = (state_r == ST_UPDATE) && (!move_legal || update_now);
  assign round_end = (state_r == ST_END);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r   <= ST_IDLE;
      pc_r      <= 1'b0;
      last_pc_r <= 1'b1;
      edge_r    <= '0;
      index_r   <= '0;
      dir_r     <= 1'b0;
      pass_r    <= '0;
      up_r      <= '0;
      down_r    <= '0;
      wait_r    <= '0;
    end else begin
      case (state_r)
        ST_IDLE: begin
          edge_r  <= '0;
          index_r <= '0;
          dir_r   <= 1'b0;
          wait_r  <= '0;
          if (i_enable && (pending_r != '0)) begin
            pc_r    <= (pending_r[0] && (!pending_r[1] || last_pc_r)) ? 1'b0 : 1'b1;
            state_r <= ST_SET;
          end
        end

        ST_SET: begin
          index_r <= (index_r == LAST_BIT) ? '0 : index_r + dq_t'(1);
          if (!i_enable) begin
            state_r <= ST_IDLE;
          end else if (index_r == LAST_BIT) begin
            state_r <= ST_OP;
          end
        end

        ST_OP: begin
          if (!i_enable) begin
            state_r <= ST_IDLE;
          end else if (op_take) begin
            state_r <= ST_WAIT;
          end
        end

        ST_WAIT: begin
          if (i_op_done) begin
            pass_r[edge_r] <= i_pass;
            edge_r         <= edge_r + 2'd1;
            if (!i_enable) begin
              state_r <= ST_IDLE;
            end else begin
              state_r <= (edge_r == 2'(NUM_EDGES - 1)) ? ST_MOVES : ST_SET;
            end
          end
        end

        // A bit failing at one edge only moves away from that edge
        ST_MOVES: begin
          for (int dir = 0; dir < 2; dir++) begin
            up_r[dir]   <= ~pass_r[2*dir] & pass_r[2*dir+1];
            down_r[dir] <= pass_r[2*dir] & ~pass_r[2*dir+1];
          end
          index_r <= '0;
          dir_r   <= 1'b0;
          state_r <= ST_UPDATE;
        end

        ST_UPDATE: begin
          if (!i_enable) begin
            state_r <= ST_IDLE;
          end else begin
            wait_r <= (move_legal && !update_now && wait_r != '1) ? wait_r + WAIT_W'(1) : wait_r;
            if (advance) begin
              index_r <= (index_r == LAST_BIT) ? '0 : index_r + dq_t'(1);
              if (index_r == LAST_BIT) begin
                dir_r <= 1'b1;
                if (dir_r) begin
                  state_r <= ST_END;
                end
              end
            end
          end
        end

        ST_END: begin
          last_pc_r <= pc_r;
          state_r   <= ST_IDLE;
        end

        default: state_r <= ST_IDLE;
      endcase
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign o_look_pc    = pc_r;
  assign o_look_dir   = (state_r == ST_UPDATE) ? dir_r : edge_r[1];
  assign o_look_index = index_r;

  always_comb begin
    o_phyctl       = '0;
    o_phyctl.pc    = pc_r;
    o_phyctl.index = PHYCTL_INDEX_W'(index_r);
    if (state_r == ST_SET && i_enable) begin
      o_phyctl.valid = 1'b1;
      o_phyctl.sel   = edge_r[1] ? PHYCTL_WR_PROBE : PHYCTL_RD_PROBE;
      o_phyctl.value = PHYCTL_VALUE_W'(probe_tap);
    end else if (update_now) begin
      o_phyctl.valid = 1'b1;
      o_phyctl.sel   = dir_r ? PHYCTL_WR_MAIN : PHYCTL_RD_MAIN;
      o_phyctl.value = PHYCTL_VALUE_W'(moved_tap);
    end
  end

  assign o_tap_we     = update_now;
  assign o_tap_pc     = pc_r;
  assign o_tap_dir    = dir_r;
  assign o_tap_index  = index_r;
  assign o_tap_value  = moved_tap;
  assign o_update_inc = update_now;
  assign o_busy       = (state_r != ST_IDLE);

  always_comb begin
    o_hold = '0;
    o_hold[pc_r] = (state_r == ST_UPDATE) && (wait_r >= WAIT_W'(HOLD_AFTER));
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // No main-tap update while a burst is in flight on its pseudo-channel
  a_update_between_bursts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_phyctl.valid && (o_phyctl.sel inside {PHYCTL_RD_MAIN, PHYCTL_WR_MAIN})
      |-> !i_inflight[o_phyctl.pc]);

  // One tap at most
  a_one_tap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tap_we |-> ((o_tap_value == i_look_tap + tap_t'(1)) && (i_look_tap != TAP_TOP))
              || ((o_tap_value == i_look_tap - tap_t'(1)) && (i_look_tap != '0)));

  a_no_double_move :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == ST_UPDATE) |-> !(move_up && move_down));

  a_op_needs_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_op_valid |-> i_shadow[pc_r] || credit_r[pc_r] >= budget_t'(need));
`endif

endmodule
