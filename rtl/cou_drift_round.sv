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
    output logic o_finishing,

    // Budget and bus direction of this pseudo-channel
    input  logic i_affordable,
    output logic o_charge,
    input  logic i_last_write,

    // Maintenance operations and their results
    output logic      o_op_valid,
    output maint_op_t o_op,
    input  logic      i_op_ready,
    input  logic      i_port_quiet,
    input  logic      i_ret_valid,
    input  result_t   i_ret_result,
    input  dq_mask_t  i_ret_pass,

    // Shared lookup slot, and the registered lookup of the cycle before
    output logic o_slot_req,
    output logic o_look_dir,
    output dq_t  o_look_index,
    input  logic i_step,
    input  logic i_looked_dir,
    input  dq_t  i_looked_index,
    input  tap_t i_look_tap,
    input  tap_t i_look_low,
    input  tap_t i_look_high,

    // Bit in hand
    output logic o_step_dir,
    output dq_t  o_step_index,

    // Probe-tap write or main-tap shadow write in the step cycle
    output logic              o_ctl_valid,
    output phyctl_sel_e       o_ctl_sel,
    output tap_t              o_ctl_value,
    output logic        [1:0] o_ctl_set,
    output logic              o_update,

    // Tracked window of the bit in hand, written in the step cycle
    output logic o_store_we,
    output tap_t o_store_tap,
    output tap_t o_store_low,
    output tap_t o_store_high,

    // Commit of the written shadows
    output logic o_commit_req,
    input  logic i_commit_done
);

  localparam int NUM_EDGES = 2 * DRIFT_SETS;
  localparam int EDGE_W = 3;
  localparam int EDGE_COUNT_W = EDGE_W + 1;
  localparam int ACCESS_W = 4;
  localparam dq_t LAST_BIT = dq_t'(NUM_BITS - 1);
  localparam tap_t TAP_TOP = tap_t'(NUM_TAPS - 1);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_SET,
    ST_ACCESS,
    ST_UPDATE,
    ST_COMMIT
  } state_e;

  typedef logic [EDGE_COUNT_W-1:0] count_t;
  typedef logic [EDGE_W-1:0] edge_t;
  typedef logic [ACCESS_W-1:0] access_t;

  // ===========================================================================
  // State
  // ===========================================================================
  // Edge bits are {outer, high, write}, so the probe-tap set of an edge is
  // {outer, high} + 1 and the probe taps go out set by set, reads first.
  state_e                   state_r;
  count_t                   set_count_r;
  dq_t                      set_index_r;
  access_t                  access_r;
  logic                     op_taken_r;
  access_t                  access_now;
  count_t                   result_count_r;
  logic                     first_write_r;
  logic                     moved_r;
  dq_t                      index_r;
  logic                     dir_r;
  dq_mask_t [NUM_EDGES-1:0] pass_r;

  edge_t                    set_edge;
  logic                     setting;
  logic                     set_step;
  logic                     pos_dir;
  dq_t                      pos_index;
  logic                     next_dir;
  dq_t                      next_index;
  logic                     step_ok;
  logic                     op_take;
  logic                     results_done;
  logic                     accesses_done;

  assign set_edge = set_count_r[EDGE_W-1:0];
  assign setting = (state_r == ST_SET) && (set_count_r != count_t'(NUM_EDGES));
  assign set_step = setting && step_ok && i_enable;
  assign op_take = o_op_valid && i_op_ready;
  assign accesses_done = (access_now == access_t'(DRIFT_ACCESSES));
  assign results_done = (result_count_r == count_t'(DRIFT_RESULTS));

  // ===========================================================================
  // Lookup position
  // ===========================================================================
  // The bit in hand is stepped from the lookup of the cycle before when that
  // lookup names it. While it is stepped, the bit after it is looked up, so
  // a round keeps one bit per cycle. When the step does not advance, the
  // next lookup names the wrong bit and the bit in hand is looked up again.
  assign pos_dir = (state_r == ST_UPDATE) ? dir_r : set_edge[0];
  assign pos_index = (state_r == ST_UPDATE) ? index_r : set_index_r;
  assign next_index = (pos_index == LAST_BIT) ? '0 : pos_index + dq_t'(1);

  always_comb begin
    if (pos_index != LAST_BIT) begin
      next_dir = pos_dir;
    end else if (state_r == ST_UPDATE) begin
      next_dir = 1'b1;
    end else begin
      next_dir = !set_edge[0];
    end
  end

  assign step_ok = i_step && (i_looked_dir == pos_dir) && (i_looked_index == pos_index);

  // ===========================================================================
  // Probe taps
  // ===========================================================================
  logic [TAP_W+1:0] high_sum;
  logic [TAP_W+1:0] low_sum;
  tap_t             probe_tap;

  assign high_sum = {2'b00, i_look_tap} + {2'b00, i_look_high} + (TAP_W + 2)'(set_edge[2]);
  assign low_sum  = {2'b00, i_look_low} + (TAP_W + 2)'(set_edge[2]);

  always_comb begin
    if (set_edge[1]) begin
      probe_tap = (high_sum > (TAP_W + 2)'(TAP_TOP)) ? TAP_TOP : high_sum[TAP_W-1:0];
    end else begin
      probe_tap = (low_sum > {2'b00, i_look_tap}) ? '0 : i_look_tap - low_sum[TAP_W-1:0];
    end
  end

  // ===========================================================================
  // Accesses
  // ===========================================================================
  // Three groups of four, one per probe-tap set: probe writes (W), probe
  // reads (R) and the read-backs of the writes (B). The set's low bit picks
  // the bank of VBA 7, so each group alternates bank groups.
  //
  // The writes are requested first, and after a write the round runs W B R.
  // After a read it runs W R B and holds B until the four R results are in.
  // The queued writes then keep the maintenance row open in both banks that
  // R has opened, so the write group issues in one run once B makes it due.
  // Reads carry their result number: the set for R, four more than the set
  // for B.
  //
  // A read-back result can return while a later read-back still waits for
  // its grant, so the hold ends at four results and does not come back.
  logic [1:0] access_group;
  logic [1:0] access_set;
  logic       is_probe_read;
  logic       is_probe_write;
  logic       readback_held;

  assign access_group = access_now[3:2];
  assign access_set = access_now[1:0];
  assign is_probe_write = (access_group == 2'd0);
  assign is_probe_read = first_write_r ? (access_group == 2'd2) : (access_group == 2'd1);
  assign readback_held  = !first_write_r && (access_group == 2'd2)
                       && (result_count_r < count_t'(DRIFT_SETS));

  assign o_op_valid = (state_r == ST_ACCESS) && i_enable && !accesses_done && !readback_held
                   && ((access_now != '0) || i_affordable);
  assign o_charge = op_take && (access_now == '0);

  always_comb begin
    o_op              = '0;
    o_op.stream       = 1'b1;
    o_op.two_reads    = 1'b0;
    o_op.pattern_mode = 1'b0;
    o_op.member       = access_set[0];
    if (is_probe_read) begin
      o_op.kind   = OP_READ;
      o_op.col    = COL_DRIFT_READ;
      o_op.probe  = probe_t'(access_set) + probe_t'(1);
      o_op.result = {1'b0, access_set};
    end else if (is_probe_write) begin
      o_op.kind  = OP_WRITE;
      o_op.col   = COL_DRIFT_WRITE + col_t'(access_set);
      o_op.probe = probe_t'(access_set) + probe_t'(1);
    end else begin
      o_op.kind   = OP_READ;
      o_op.col    = COL_DRIFT_WRITE + col_t'(access_set);
      o_op.probe  = PROBE_MAIN;
      o_op.result = {1'b1, access_set};
    end
  end

  // ===========================================================================
  // Window and main-tap update of one bit
  // ===========================================================================
  // Each edge of the window moves by one: in when its inner probe fails, out
  // when its outer probe passes. The main tap then steps one tap towards the
  // centre of the new window. The step is worked out on the distances from
  // the main tap, which keeps the adders at eight bits and off the tap itself.
  // With d = high - low, the centre floor((2 tap + d) / 2) lies above the
  // tap when d >= 2 and below it when d < 0. The edges stay on either side of
  // the main tap, so the stored distances never go negative.
  typedef logic signed [TAP_W+1:0] wide_t;

  logic  inner_low;
  logic  inner_high;
  logic  outer_low;
  logic  outer_high;
  logic  low_at_zero;
  logic  high_at_top;
  wide_t low_dist;
  wide_t high_dist;
  wide_t low_moved;
  wide_t high_moved;
  wide_t low_next;
  wide_t high_next;
  wide_t spread;
  wide_t shift;
  logic  move;
  logic  move_up;
  tap_t  tap_next;
  logic  window_change;
  logic  update_now;
  logic  store_now;
  logic  advance;

  assign inner_low   = pass_r[{2'b00, dir_r}][index_r];
  assign inner_high  = pass_r[{2'b01, dir_r}][index_r];
  assign outer_low   = pass_r[{2'b10, dir_r}][index_r];
  assign outer_high  = pass_r[{2'b11, dir_r}][index_r];
  assign low_dist    = wide_t'({2'b00, i_look_low});
  assign high_dist   = wide_t'({2'b00, i_look_high});
  assign low_at_zero = (i_look_tap == i_look_low);
  assign high_at_top = ({1'b0, i_look_tap} + {1'b0, i_look_high}) >= {1'b0, TAP_TOP};

  // Edge moves as distances from the main tap
  always_comb begin
    if (!inner_low) begin
      low_moved = low_dist - wide_t'(1);
    end else if (outer_low && !low_at_zero) begin
      low_moved = low_dist + wide_t'(1);
    end else begin
      low_moved = low_dist;
    end
    if (!inner_high) begin
      high_moved = high_dist - wide_t'(1);
    end else if (outer_high && !high_at_top) begin
      high_moved = high_dist + wide_t'(1);
    end else begin
      high_moved = high_dist;
    end

    // A window that closed gives no information, so it is kept
    if ((low_moved + high_moved) < 0) begin
      low_next  = low_dist;
      high_next = high_dist;
    end else begin
      low_next  = low_moved;
      high_next = high_moved;
    end
  end

  // Main-tap step
  assign spread = high_next - low_next;
  assign move_up = (spread >= wide_t'(2));
  assign move = move_up || (spread < 0);
  assign shift = move_up ? wide_t'(1) : (move ? -wide_t'(1) : '0);
  assign tap_next = i_look_tap + tap_t'(shift);
  assign window_change = move || (low_next != low_dist) || (high_next != high_dist);

  // Main taps go to their shadows at any time, and the commit after the
  // round's last bit takes them to the PHY
  assign update_now = (state_r == ST_UPDATE) && step_ok && move;
  assign store_now = (state_r == ST_UPDATE) && step_ok && window_change;
  assign advance = (state_r == ST_UPDATE) && step_ok;

  // ===========================================================================
  // Access count
  // ===========================================================================
  // The port's ready carries its arbiter grant, which comes late in the
  // cycle, so a take is registered and counted in the next cycle. The ops of
  // that cycle read the count with the registered take added.
  assign access_now = access_r + access_t'(op_taken_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_taken_r <= 1'b0;
    end else begin
      op_taken_r <= op_take;
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= ST_IDLE;
      set_count_r    <= '0;
      set_index_r    <= '0;
      access_r       <= '0;
      result_count_r <= '0;
      first_write_r  <= 1'b0;
      moved_r        <= 1'b0;
      index_r        <= '0;
      dir_r          <= 1'b0;
      pass_r         <= '0;
    end else begin
      case (state_r)
        ST_IDLE: begin
          set_count_r    <= '0;
          set_index_r    <= '0;
          access_r       <= '0;
          result_count_r <= '0;
          moved_r        <= 1'b0;
          index_r        <= '0;
          dir_r          <= 1'b0;
          if (i_enable && i_start) begin
            state_r <= ST_SET;
          end
        end

        ST_SET: begin
          if (set_step) begin
            set_index_r <= (set_index_r == LAST_BIT) ? '0 : set_index_r + dq_t'(1);
            if (set_index_r == LAST_BIT) begin
              set_count_r <= set_count_r + count_t'(1);
            end
          end
          first_write_r <= i_last_write;
          if (!i_enable) begin
            state_r <= ST_IDLE;
          end else if (set_count_r == count_t'(NUM_EDGES)) begin
            state_r <= ST_ACCESS;
          end
        end

        ST_ACCESS: begin
          access_r <= access_now;
          if (i_ret_valid) begin
            pass_r[{i_ret_result[1:0], i_ret_result[2]}] <= i_ret_pass;
            result_count_r                               <= result_count_r + count_t'(1);
          end

          // Accesses already requested are seen through before a stop
          if (!i_enable) begin
            if (i_port_quiet) begin
              state_r <= ST_IDLE;
            end
          end else if (results_done) begin
            state_r <= ST_UPDATE;
          end
        end

        ST_UPDATE: begin
          if (update_now) begin
            moved_r <= 1'b1;
          end
          if (advance) begin
            index_r <= (index_r == LAST_BIT) ? '0 : index_r + dq_t'(1);
            if (index_r == LAST_BIT) begin
              dir_r <= 1'b1;
              if (dir_r) begin
                state_r <= (moved_r || update_now) ? ST_COMMIT : ST_IDLE;
              end
            end
          end
        end

        ST_COMMIT: begin
          if (i_commit_done) begin
            state_r <= ST_IDLE;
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
  assign o_finishing = (state_r == ST_UPDATE) || (state_r == ST_COMMIT);
  assign o_slot_req = (setting && i_enable) || (state_r == ST_UPDATE);
  assign o_step_dir = pos_dir;
  assign o_step_index = pos_index;
  assign o_look_dir = step_ok ? next_dir : pos_dir;
  assign o_look_index = step_ok ? next_index : pos_index;
  assign o_commit_req = (state_r == ST_COMMIT);

  always_comb begin
    o_ctl_valid = 1'b0;
    o_ctl_sel   = PHYCTL_RD_PROBE;
    o_ctl_value = probe_tap;
    o_ctl_set   = set_edge[2:1];
    if (set_step) begin
      o_ctl_valid = 1'b1;
      o_ctl_sel   = set_edge[0] ? PHYCTL_WR_PROBE : PHYCTL_RD_PROBE;
    end else if (update_now) begin
      o_ctl_valid = 1'b1;
      o_ctl_sel   = dir_r ? PHYCTL_WR_MAIN : PHYCTL_RD_MAIN;
      o_ctl_value = tap_next;
      o_ctl_set   = '0;
    end
  end

  assign o_update     = update_now;
  assign o_store_we   = store_now;
  assign o_store_tap  = tap_next;
  assign o_store_low  = tap_t'(low_next + shift);
  assign o_store_high = tap_t'(high_next - shift);

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // The main tap stays inside its window, so the stored distances are valid
  a_window_around_tap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_store_we |-> (low_next + shift >= 0) && (high_next - shift >= 0));

  // The distance form of the step holds only for a window inside the tap range
  a_window_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == ST_UPDATE) && step_ok |-> (i_look_low <= i_look_tap)
      && ({1'b0, i_look_tap} + {1'b0, i_look_high} <= {1'b0, TAP_TOP}));

  // Every probe tap is written before the first access
  a_access_after_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_op_valid |-> set_count_r == count_t'(NUM_EDGES));

  // Results come only for accesses made, each once
  a_result_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ret_valid && (state_r == ST_ACCESS) |-> result_count_r < count_t'(DRIFT_RESULTS));

  a_first_access_paid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_op_valid && (access_now == '0) |-> i_affordable);

  // Takes are made only in ST_ACCESS, so none is left to count outside it
  a_take_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    op_taken_r |-> (state_r == ST_ACCESS));

  a_no_probe_write_in_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ctl_valid && (state_r != ST_SET) |-> (o_ctl_sel inside {PHYCTL_RD_MAIN, PHYCTL_WR_MAIN}));
`endif

endmodule
