// =============================================================================
// cou_drift_round.sv : drift round of one pseudo-channel
// =============================================================================

module cou_drift_round
  import cou_pkg::*;
  import cou_maint_pkg::*;
#(
    parameter int NUM_BITS = DQ_BITS
) (
    input logic i_clk,
    input logic i_rst_n,

    // Round control
    input  logic i_enable,
    input  logic i_start,
    output logic o_idle,

    // Back-end state of this pseudo-channel
    input logic i_affordable,
    input logic i_inflight,

    // Maintenance operations
    output logic      o_op_valid,
    output maint_op_t o_op,
    input  logic      i_op_ready,
    input  logic      i_op_done,
    input  dq_mask_t  i_pass,

    // Shared PHY control and lookup slot
    output logic o_slot_req,
    input  logic i_slot_grant,
    output logic o_look_dir,
    output dq_t  o_look_index,
    input  tap_t i_look_tap,
    input  tap_t i_look_low,
    input  tap_t i_look_high,

    // Probe-tap write or main-tap update in the granted slot
    output logic        o_ctl_valid,
    output phyctl_sel_e o_ctl_sel,
    output tap_t        o_ctl_value,
    output logic        o_update,
    output logic        o_update_dir,

    // Updates have waited long enough to hold client admission
    output logic o_hold
);

  localparam int NUM_EDGES = 4;
  localparam int EDGE_COUNT_W = 3;
  localparam int HOLD_AFTER = 64;
  localparam int WAIT_W = 7;
  localparam dq_t LAST_BIT = dq_t'(NUM_BITS - 1);
  localparam tap_t TAP_TOP = tap_t'(NUM_TAPS - 1);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_PROBE,
    ST_UPDATE
  } state_e;

  typedef logic [EDGE_COUNT_W-1:0] count_t;

  // ===========================================================================
  // Round state
  // ===========================================================================
  state_e                   state_r;
  count_t                   set_count_r;
  dq_t                      set_index_r;
  count_t                   issue_count_r;
  count_t                   done_count_r;
  dq_t                      index_r;
  logic                     dir_r;
  dq_mask_t [NUM_EDGES-1:0] pass_r;
  dq_mask_t [          1:0] up_r;
  dq_mask_t [          1:0] down_r;
  logic     [   WAIT_W-1:0] wait_r;

  logic                     set_dir;
  logic                     set_high;
  logic                     issue_dir;
  logic                     issue_high;
  logic                     setting;
  logic                     set_step;
  logic                     op_take;
  logic                     op_open;
  logic                     probes_done;

  // Edges run read low, write low, read high, write high. Neighbouring edges
  // use different probe-tap sets, so the taps of the next edge are written
  // while the access of the current one is in flight.
  assign set_dir    = set_count_r[0];
  assign set_high   = set_count_r[1];
  assign issue_dir  = issue_count_r[0];
  assign issue_high = issue_count_r[1];

  // The taps of an edge are written once the access two edges back, which
  // uses the same set, has returned
  assign setting = (state_r == ST_PROBE) && (set_count_r != count_t'(NUM_EDGES))
                && ((set_count_r < count_t'(2)) || (done_count_r >= set_count_r - count_t'(1)));
  assign set_step = setting && i_slot_grant;
  assign op_open = (issue_count_r != done_count_r);
  assign op_take = o_op_valid && i_op_ready;
  assign probes_done = (done_count_r == count_t'(NUM_EDGES));

  // ===========================================================================
  // Probe taps
  // ===========================================================================
  logic [TAP_W:0] high_sum;
  tap_t           probe_tap;

  assign high_sum = {1'b0, i_look_tap} + {1'b0, i_look_high};
  assign probe_tap = set_high ? (high_sum[TAP_W] ? TAP_TOP : high_sum[TAP_W-1:0])
                              : ((i_look_low > i_look_tap) ? '0 : i_look_tap - i_look_low);

  // ===========================================================================
  // Accesses
  // ===========================================================================
  assign o_op_valid = (state_r == ST_PROBE) && i_enable && !op_open
                   && (issue_count_r < set_count_r) && i_affordable;

  always_comb begin
    o_op = '0;
    if (issue_dir) begin
      o_op.kind = OP_WRITE_READ;
      o_op.col  = issue_high ? COL_DRIFT_WRITE_HI : COL_DRIFT_WRITE_LO;
    end else begin
      o_op.kind = OP_READ;
      o_op.col  = COL_DRIFT_READ;
    end
    o_op.two_reads    = 1'b0;
    o_op.probe        = 1'b1;
    o_op.pattern_mode = 1'b0;
  end

  // ===========================================================================
  // Main-tap updates
  // ===========================================================================
  logic move_up;
  logic move_down;
  logic move_legal;
  logic update_now;
  logic advance;

  assign move_up = up_r[dir_r][index_r];
  assign move_down = down_r[dir_r][index_r];
  assign move_legal = (move_up && i_look_tap != TAP_TOP) || (move_down && i_look_tap != '0);

  // An update goes out only in a cycle with no burst in flight on the channel
  assign update_now = (state_r == ST_UPDATE) && i_slot_grant && move_legal && !i_inflight && i_enable;
  assign advance = (state_r == ST_UPDATE) && i_slot_grant && (!move_legal || update_now);

  // ===========================================================================
  // Sequence
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= ST_IDLE;
      set_count_r   <= '0;
      set_index_r   <= '0;
      issue_count_r <= '0;
      done_count_r  <= '0;
      index_r       <= '0;
      dir_r         <= 1'b0;
      pass_r        <= '0;
      up_r          <= '0;
      down_r        <= '0;
      wait_r        <= '0;
    end else begin
      case (state_r)
        ST_IDLE: begin
          set_count_r   <= '0;
          set_index_r   <= '0;
          issue_count_r <= '0;
          done_count_r  <= '0;
          index_r       <= '0;
          dir_r         <= 1'b0;
          wait_r        <= '0;
          if (i_enable && i_start) begin
            state_r <= ST_PROBE;
          end
        end

        ST_PROBE: begin
          if (set_step) begin
            set_index_r <= (set_index_r == LAST_BIT) ? '0 : set_index_r + dq_t'(1);
            if (set_index_r == LAST_BIT) begin
              set_count_r <= set_count_r + count_t'(1);
            end
          end
          if (op_take) begin
            issue_count_r <= issue_count_r + count_t'(1);
          end
          if (i_op_done && op_open) begin
            pass_r[done_count_r[1:0]] <= i_pass;
            done_count_r              <= done_count_r + count_t'(1);
          end

          // An access in flight is seen through before the round stops
          if (!i_enable && !op_open) begin
            state_r <= ST_IDLE;
          end else if (probes_done) begin
            // A bit failing at one edge only moves away from that edge
            for (int dir = 0; dir < 2; dir++) begin
              up_r[dir]   <= ~pass_r[dir] & pass_r[2+dir];
              down_r[dir] <= pass_r[dir] & ~pass_r[2+dir];
            end
            state_r <= ST_UPDATE;
          end
        end

        ST_UPDATE: begin
          if (!i_enable) begin
            state_r <= ST_IDLE;
          end else begin
            if (i_slot_grant && move_legal && !update_now && (wait_r != '1)) begin
              wait_r <= wait_r + WAIT_W'(1);
            end
            if (advance) begin
              index_r <= (index_r == LAST_BIT) ? '0 : index_r + dq_t'(1);
              if (index_r == LAST_BIT) begin
                dir_r <= 1'b1;
                if (dir_r) begin
                  state_r <= ST_IDLE;
                end
              end
            end
          end
        end

        default: state_r <= ST_IDLE;
      endcase
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign o_idle = (state_r == ST_IDLE);
  assign o_slot_req = (setting || (state_r == ST_UPDATE)) && i_enable;
  assign o_look_dir = (state_r == ST_UPDATE) ? dir_r : set_dir;
  assign o_look_index = (state_r == ST_UPDATE) ? index_r : set_index_r;

  always_comb begin
    o_ctl_valid  = 1'b0;
    o_ctl_sel    = PHYCTL_RD_PROBE;
    o_ctl_value  = probe_tap;
    o_update     = update_now;
    o_update_dir = dir_r;
    if (set_step && i_enable) begin
      o_ctl_valid = 1'b1;
      o_ctl_sel   = set_dir ? PHYCTL_WR_PROBE : PHYCTL_RD_PROBE;
    end else if (update_now) begin
      o_ctl_valid = 1'b1;
      o_ctl_sel   = dir_r ? PHYCTL_WR_MAIN : PHYCTL_RD_MAIN;
      o_ctl_value = move_up ? i_look_tap + tap_t'(1) : i_look_tap - tap_t'(1);
    end
  end

  assign o_hold = (state_r == ST_UPDATE) && (wait_r >= WAIT_W'(HOLD_AFTER));

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_update_between_bursts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_update |-> !i_inflight && i_slot_grant);

  a_no_double_move :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == ST_UPDATE) |-> !(move_up && move_down));

  a_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue_count_r - done_count_r <= count_t'(1));

  // Probe taps of a set never change under an access that uses them
  a_probe_set_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    set_step |-> !(op_open && (done_count_r[0] == set_dir)));

  a_op_after_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_op_valid |-> issue_count_r < set_count_r);
`endif

endmodule
