// =============================================================================
// cou_train.sv : gate, deskew and Vref training sequencer
// =============================================================================

module cou_train
  import cou_pkg::*;
  import cou_maint_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Control and status
    input  logic        i_start,
    input  logic        i_ready,
    input  logic        i_idle,
    output logic        o_busy,
    output logic        o_init_done,
    output logic        o_error,
    output logic        o_finished,
    output train_step_e o_fail_step,
    output logic        o_fail_pc,
    output dq_t         o_fail_index,

    // Maintenance operations of the pseudo-channel under training
    output logic      o_op_valid,
    output logic      o_op_pc,
    output maint_op_t o_op,
    input  logic      i_op_ready,
    input  logic      i_op_done,
    input  dq_mask_t  i_pass,
    input  dq_mask_t  i_inverted,

    // Read-pattern mode
    output logic o_mrs_valid,
    output logic o_mrs_pc,
    output row_t o_mrs_opcode,
    input  logic i_mrs_grant,

    // PHY control, always taken while training runs
    output phyctl_t o_phyctl,

    // Result store
    output logic               o_store_clear,
    output logic               o_gate_we,
    output logic  [LANE_W-1:0] o_gate_lane,
    output gate_t              o_gate_value,
    output logic               o_vref_we,
    output vref_t              o_vref_value,
    output eye_t               o_vref_width,
    output logic               o_wr_width_we,
    output eye_t               o_wr_width,
    output logic               o_bit_we,
    output logic               o_bit_dir,
    output dq_t                o_bit_index,
    output tap_t               o_bit_tap,
    output tap_t               o_bit_low,
    output tap_t               o_bit_high,
    output dq_t                o_look_index,
    input  tap_t               i_look_tap
);

  localparam int DRAIN_CYCLES = 16;
  localparam int DRAIN_W = 5;
  localparam dq_t LAST_BIT = dq_t'(DQ_BITS - 1);
  localparam dq_t LAST_LANE = dq_t'(NUM_LANES - 1);
  localparam tap_t LAST_TAP = tap_t'(NUM_TAPS - 1);
  localparam tap_t LAST_GATE = tap_t'(NUM_GATES - 1);
  localparam eye_t EYE_MAX = '1;

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_DRAIN,
    ST_MRS,
    ST_GATE_SET,
    ST_GATE_OP,
    ST_GATE_WAIT,
    ST_GATE_CHECK,
    ST_GATE_APPLY,
    ST_SWEEP_SET,
    ST_SWEEP_OP,
    ST_SWEEP_WAIT,
    ST_SWEEP_END,
    ST_COMMIT,
    ST_VREF_SET,
    ST_VREF_SCAN,
    ST_VREF_KEEP,
    ST_FINISH_VREF,
    ST_FINISH_RD,
    ST_FINISH_WR,
    ST_FINAL_OP,
    ST_FINAL_WAIT,
    ST_FAIL,
    ST_DONE
  } state_e;

  // ===========================================================================
  // State
  // ===========================================================================
  state_e                         state_r;
  state_e                         mrs_next_r;
  logic                           mrs_on_r;
  logic                           final_member_r;
  logic                           start_pending_r;
  logic        [     DRAIN_W-1:0] drain_r;
  logic                           pc_r;
  train_step_e                    step_r;
  dq_t                            index_r;
  tap_t                           tap_r;
  logic        [VREF_INDEX_W-1:0] vref_index_r;
  eye_t                           worst_r;
  eye_t                           best_worst_r;
  vref_t                          best_vref_r;
  logic        [   NUM_LANES-1:0] gate_found_r;
  gate_t       [   NUM_LANES-1:0] gate_value_r;
  logic                           fail_r;
  train_step_e                    fail_step_r;
  dq_t                            fail_index_r;

  // ===========================================================================
  // Windows
  // ===========================================================================
  logic                           window_clear;
  logic                           window_valid;
  logic                           window_keep;
  dq_mask_t                       found;
  tap_t        [     DQ_BITS-1:0] window_lo;
  tap_t        [     DQ_BITS-1:0] window_hi;
  tap_t        [     DQ_BITS-1:0] kept_lo;
  tap_t        [     DQ_BITS-1:0] kept_hi;

  cou_train_window u_window (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_clear  (window_clear),
      .i_valid  (window_valid),
      .i_tap    (tap_r),
      .i_pass   (i_pass),
      .i_keep   (window_keep),
      .o_found  (found),
      .o_lo     (window_lo),
      .o_hi     (window_hi),
      .o_kept_lo(kept_lo),
      .o_kept_hi(kept_hi)
  );

  // Centre of the bit at index_r, from the current or the kept window
  tap_t                 bit_lo;
  tap_t                 bit_hi;
  eye_t                 bit_sum;
  tap_t                 centre;
  eye_t                 width;
  eye_t                 scan_width;
  eye_t                 worst_nxt;
  dq_t                  first_missing;
  dq_t                  first_lane;
  logic [NUM_LANES-1:0] lane_ok;

  assign bit_lo     = (state_r == ST_FINISH_RD) ? kept_lo[index_r] : window_lo[index_r];
  assign bit_hi     = (state_r == ST_FINISH_RD) ? kept_hi[index_r] : window_hi[index_r];
  assign bit_sum    = eye_t'(bit_lo) + eye_t'(bit_hi);
  assign centre     = tap_t'(bit_sum >> 1);
  assign width      = eye_t'(bit_hi - bit_lo) + eye_t'(1);
  assign scan_width = found[index_r] ? width : '0;
  assign worst_nxt  = (scan_width < worst_r) ? scan_width : worst_r;

  always_comb begin
    first_missing = '0;
    for (int d = DQ_BITS - 1; d >= 0; d--) begin
      if (!found[d]) begin
        first_missing = dq_t'(d);
      end
    end
    first_lane = '0;
    for (int l = NUM_LANES - 1; l >= 0; l--) begin
      if (!gate_found_r[l]) begin
        first_lane = dq_t'(l);
      end
    end
  end

  // A lane passes a gate offset when every bit reads right or every bit inverted
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      lane_ok[l] = &(i_pass[LANE_BEAT_W*l+:LANE_BEAT_W] | i_inverted[LANE_BEAT_W*l+:LANE_BEAT_W]);
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================
  logic start_now;
  logic op_take;

  assign start_now = (state_r == ST_IDLE) && (i_start || start_pending_r) && i_ready;
  assign op_take   = o_op_valid && i_op_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r         <= ST_IDLE;
      mrs_next_r      <= ST_IDLE;
      mrs_on_r        <= 1'b0;
      final_member_r  <= 1'b0;
      start_pending_r <= 1'b0;
      drain_r         <= '0;
      pc_r            <= 1'b0;
      step_r          <= STEP_NONE;
      index_r         <= '0;
      tap_r           <= '0;
      vref_index_r    <= '0;
      worst_r         <= EYE_MAX;
      best_worst_r    <= '0;
      best_vref_r     <= vref_t'(VREF_DEFAULT);
      gate_found_r    <= '0;
      gate_value_r    <= '0;
      fail_r          <= 1'b0;
      fail_step_r     <= STEP_NONE;
      fail_index_r    <= '0;
      o_busy          <= 1'b0;
      o_init_done     <= 1'b0;
      o_error         <= 1'b0;
      o_finished      <= 1'b0;
    end else begin
      if (i_start && (state_r != ST_IDLE || !i_ready)) begin
        start_pending_r <= (state_r == ST_IDLE);
      end

      case (state_r)
        ST_IDLE: begin
          if (start_now) begin
            start_pending_r <= 1'b0;
            o_busy          <= 1'b1;
            o_init_done     <= 1'b0;
            o_error         <= 1'b0;
            o_finished      <= 1'b0;
            fail_r          <= 1'b0;
            fail_step_r     <= STEP_NONE;
            fail_index_r    <= '0;
            drain_r         <= '0;
            pc_r            <= 1'b0;
            state_r         <= ST_DRAIN;
          end
        end

        // Client admission is held from here until the end
        ST_DRAIN: begin
          drain_r <= i_idle ? drain_r + DRAIN_W'(1) : '0;
          if (drain_r == DRAIN_W'(DRAIN_CYCLES)) begin
            mrs_on_r     <= 1'b1;
            mrs_next_r   <= ST_GATE_SET;
            step_r       <= STEP_GATE;
            tap_r        <= '0;
            index_r      <= '0;
            gate_found_r <= '0;
            state_r      <= ST_MRS;
          end
        end

        ST_MRS: begin
          if (i_mrs_grant) begin
            state_r <= mrs_next_r;
          end
        end

        // Read gate
        ST_GATE_SET: begin
          index_r <= (index_r == LAST_LANE) ? '0 : index_r + dq_t'(1);
          if (index_r == LAST_LANE) begin
            state_r <= ST_GATE_OP;
          end
        end

        ST_GATE_OP: begin
          if (op_take) begin
            state_r <= ST_GATE_WAIT;
          end
        end

        ST_GATE_WAIT: begin
          if (i_op_done) begin
            for (int l = 0; l < NUM_LANES; l++) begin
              if (lane_ok[l] && !gate_found_r[l]) begin
                gate_found_r[l] <= 1'b1;
                gate_value_r[l] <= tap_r[GATE_W-1:0];
              end
            end
            tap_r   <= tap_r + tap_t'(1);
            state_r <= (tap_r == LAST_GATE) ? ST_GATE_CHECK : ST_GATE_SET;
          end
        end

        ST_GATE_CHECK: begin
          index_r <= '0;
          if (!(&gate_found_r)) begin
            fail_step_r  <= STEP_GATE;
            fail_index_r <= first_lane;
            state_r      <= ST_FAIL;
          end else begin
            state_r <= ST_GATE_APPLY;
          end
        end

        ST_GATE_APPLY: begin
          index_r <= (index_r == LAST_LANE) ? '0 : index_r + dq_t'(1);
          if (index_r == LAST_LANE) begin
            step_r  <= STEP_READ;
            tap_r   <= '0;
            state_r <= ST_SWEEP_SET;
          end
        end

        // Tap sweep of the probe taps
        ST_SWEEP_SET: begin
          index_r <= (index_r == LAST_BIT) ? '0 : index_r + dq_t'(1);
          if (index_r == LAST_BIT) begin
            state_r <= ST_SWEEP_OP;
          end
        end

        ST_SWEEP_OP: begin
          if (op_take) begin
            state_r <= ST_SWEEP_WAIT;
          end
        end

        ST_SWEEP_WAIT: begin
          if (i_op_done) begin
            tap_r   <= tap_r + tap_t'(1);
            state_r <= (tap_r == LAST_TAP) ? ST_SWEEP_END : ST_SWEEP_SET;
          end
        end

        ST_SWEEP_END: begin
          index_r <= '0;
          worst_r <= EYE_MAX;
          if (step_r == STEP_VREF) begin
            state_r <= ST_VREF_SCAN;
          end else if (!(&found)) begin
            fail_step_r  <= step_r;
            fail_index_r <= first_missing;
            state_r      <= ST_FAIL;
          end else begin
            state_r <= ST_COMMIT;
          end
        end

        // Centres of the read or write deskew
        ST_COMMIT: begin
          index_r <= (index_r == LAST_BIT) ? '0 : index_r + dq_t'(1);
          worst_r <= worst_nxt;
          if (index_r == LAST_BIT) begin
            tap_r <= '0;
            if (step_r == STEP_READ) begin
              mrs_on_r   <= 1'b0;
              mrs_next_r <= ST_SWEEP_SET;
              step_r     <= STEP_WRITE;
            end else begin
              mrs_on_r     <= 1'b1;
              mrs_next_r   <= ST_VREF_SET;
              step_r       <= STEP_VREF;
              vref_index_r <= '0;
              best_worst_r <= '0;
              best_vref_r  <= vref_t'(VREF_DEFAULT);
            end
            state_r <= ST_MRS;
          end
        end

        // Read Vref sweep
        ST_VREF_SET: begin
          tap_r   <= '0;
          index_r <= '0;
          state_r <= ST_SWEEP_SET;
        end

        ST_VREF_SCAN: begin
          index_r <= (index_r == LAST_BIT) ? '0 : index_r + dq_t'(1);
          worst_r <= worst_nxt;
          if (index_r == LAST_BIT) begin
            state_r <= ST_VREF_KEEP;
          end
        end

        ST_VREF_KEEP: begin
          if (worst_r > best_worst_r) begin
            best_worst_r <= worst_r;
            best_vref_r  <= vref_code(vref_index_r);
          end
          vref_index_r <= vref_index_r + VREF_INDEX_W'(1);
          if (vref_index_r != VREF_INDEX_W'(NUM_VREFS - 1)) begin
            state_r <= ST_VREF_SET;
          end else if (worst_r == '0 && best_worst_r == '0) begin
            fail_step_r  <= STEP_VREF;
            fail_index_r <= first_missing;
            state_r      <= ST_FAIL;
          end else begin
            state_r <= ST_FINISH_VREF;
          end
        end

        // Final settings
        ST_FINISH_VREF: begin
          index_r <= '0;
          state_r <= ST_FINISH_RD;
        end

        ST_FINISH_RD: begin
          index_r <= (index_r == LAST_BIT) ? '0 : index_r + dq_t'(1);
          if (index_r == LAST_BIT) begin
            state_r <= ST_FINISH_WR;
          end
        end

        ST_FINISH_WR: begin
          index_r <= (index_r == LAST_BIT) ? '0 : index_r + dq_t'(1);
          if (index_r == LAST_BIT) begin
            mrs_on_r   <= 1'b0;
            mrs_next_r <= ST_FINAL_OP;
            state_r    <= ST_MRS;
          end
        end

        ST_FINAL_OP: begin
          if (op_take) begin
            state_r <= ST_FINAL_WAIT;
          end
        end

        // P goes to column 0 of bank A, then of bank B
        ST_FINAL_WAIT: begin
          if (i_op_done && !final_member_r) begin
            final_member_r <= 1'b1;
            state_r        <= ST_FINAL_OP;
          end else if (i_op_done) begin
            final_member_r <= 1'b0;
            if (pc_r) begin
              state_r <= ST_DONE;
            end else begin
              pc_r         <= 1'b1;
              mrs_on_r     <= 1'b1;
              mrs_next_r   <= ST_GATE_SET;
              step_r       <= STEP_GATE;
              tap_r        <= '0;
              index_r      <= '0;
              gate_found_r <= '0;
              state_r      <= ST_MRS;
            end
          end
        end

        // Leave read-pattern mode before client traffic resumes
        ST_FAIL: begin
          fail_r     <= 1'b1;
          mrs_on_r   <= 1'b0;
          mrs_next_r <= ST_DONE;
          state_r    <= ST_MRS;
        end

        ST_DONE: begin
          o_busy      <= 1'b0;
          o_finished  <= 1'b1;
          o_error     <= fail_r;
          o_init_done <= !fail_r;
          state_r     <= ST_IDLE;
        end

        default: state_r <= ST_IDLE;
      endcase
    end
  end

  function automatic vref_t vref_code(logic [VREF_INDEX_W-1:0] vref_index);
    return vref_t'(VREF_FIRST + VREF_STEP * int'(vref_index));
  endfunction

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign o_fail_step = fail_step_r;
  assign o_fail_pc = pc_r;
  assign o_fail_index = fail_index_r;

  assign window_clear = (state_r == ST_GATE_APPLY) || (state_r == ST_COMMIT && index_r == LAST_BIT)
                     || (state_r == ST_VREF_SET);
  assign window_valid = (state_r == ST_SWEEP_WAIT) && i_op_done;
  assign window_keep = (state_r == ST_VREF_KEEP) && (worst_r > best_worst_r);

  // Operations
  always_comb begin
    o_op_valid = 1'b0;
    o_op       = '0;
    case (state_r)
      ST_GATE_OP: begin
        o_op_valid = 1'b1;
        o_op = '{
            kind: OP_READ,
            member: 1'b0,
            col: COL_PATTERN_READ,
            two_reads: 1'b1,
            probe: PROBE_MAIN,
            pattern_mode: 1'b1,
            stream: 1'b0,
            result: '0
        };
      end
      ST_SWEEP_OP: begin
        o_op_valid = 1'b1;
        if (step_r == STEP_WRITE) begin
          o_op = '{
              kind: OP_WRITE_READ,
              member: 1'b0,
              col: COL_WRITE_BASE | col_t'(tap_r[2:0]),
              two_reads: 1'b0,
              probe: PROBE_TRAIN,
              pattern_mode: 1'b0,
              stream: 1'b0,
              result: '0
          };
        end else begin
          o_op = '{
              kind: OP_READ,
              member: 1'b0,
              col: COL_PATTERN_READ,
              two_reads: 1'b1,
              probe: PROBE_TRAIN,
              pattern_mode: 1'b1,
              stream: 1'b0,
              result: '0
          };
        end
      end
      ST_FINAL_OP: begin
        o_op_valid = 1'b1;
        o_op = '{
            kind: OP_WRITE,
            member: final_member_r,
            col: COL_DRIFT_READ,
            two_reads: 1'b0,
            probe: PROBE_MAIN,
            pattern_mode: 1'b0,
            stream: 1'b0,
            result: '0
        };
      end
      default: ;
    endcase
  end

  assign o_op_pc      = pc_r;

  // Mode register writes
  assign o_mrs_valid  = (state_r == ST_MRS);
  assign o_mrs_pc     = pc_r;
  assign o_mrs_opcode = mrs_on_r ? MR_PATTERN_ON : MR_PATTERN_OFF;

  // PHY control. The main taps written in the cycles before reach the PHY
  // with a commit in the first cycle of the mode register write that follows
  // them, which has no other update.
  logic commit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_r <= 1'b0;
    end else begin
      commit_r <= (index_r == LAST_BIT)
               && (((state_r == ST_COMMIT) && (step_r == STEP_READ)) || (state_r == ST_FINISH_WR));
    end
  end

  always_comb begin
    o_phyctl       = '0;
    o_phyctl.pc    = pc_r;
    o_phyctl.index = PHYCTL_INDEX_W'(index_r);
    case (state_r)
      ST_GATE_SET: begin
        o_phyctl.valid = 1'b1;
        o_phyctl.sel   = PHYCTL_GATE;
        o_phyctl.value = PHYCTL_VALUE_W'(tap_r[GATE_W-1:0]);
      end
      ST_GATE_APPLY: begin
        o_phyctl.valid = 1'b1;
        o_phyctl.sel   = PHYCTL_GATE;
        o_phyctl.value = PHYCTL_VALUE_W'(gate_value_r[index_r[LANE_W-1:0]]);
      end
      ST_SWEEP_SET: begin
        o_phyctl.valid = 1'b1;
        o_phyctl.sel   = (step_r == STEP_WRITE) ? PHYCTL_WR_PROBE : PHYCTL_RD_PROBE;
        o_phyctl.value = PHYCTL_VALUE_W'(tap_r);
      end
      ST_COMMIT: begin
        o_phyctl.valid = (step_r == STEP_READ);
        o_phyctl.sel   = PHYCTL_RD_MAIN;
        o_phyctl.value = PHYCTL_VALUE_W'(centre);
      end
      ST_VREF_SET: begin
        o_phyctl.valid = 1'b1;
        o_phyctl.sel   = PHYCTL_VREF;
        o_phyctl.index = '0;
        o_phyctl.value = PHYCTL_VALUE_W'(vref_code(vref_index_r));
      end
      ST_FINISH_VREF: begin
        o_phyctl.valid = 1'b1;
        o_phyctl.sel   = PHYCTL_VREF;
        o_phyctl.index = '0;
        o_phyctl.value = PHYCTL_VALUE_W'(best_vref_r);
      end
      ST_FINISH_RD: begin
        o_phyctl.valid = 1'b1;
        o_phyctl.sel   = PHYCTL_RD_MAIN;
        o_phyctl.value = PHYCTL_VALUE_W'(centre);
      end
      ST_FINISH_WR: begin
        o_phyctl.valid = 1'b1;
        o_phyctl.sel   = PHYCTL_WR_MAIN;
        o_phyctl.value = PHYCTL_VALUE_W'(i_look_tap);
      end
      default: ;
    endcase
    if (commit_r) begin
      o_phyctl.valid = 1'b1;
      o_phyctl.sel   = PHYCTL_COMMIT;
      o_phyctl.index = '0;
      o_phyctl.value = '0;
    end
  end

  // Result store
  assign o_store_clear = start_now;
  assign o_gate_we     = (state_r == ST_GATE_APPLY);
  assign o_gate_lane   = index_r[LANE_W-1:0];
  assign o_gate_value  = gate_value_r[index_r[LANE_W-1:0]];
  assign o_vref_we     = (state_r == ST_FINISH_VREF);
  assign o_vref_value  = best_vref_r;
  assign o_vref_width  = best_worst_r;
  assign o_wr_width_we = (state_r == ST_COMMIT) && (step_r == STEP_WRITE) && (index_r == LAST_BIT);
  assign o_wr_width    = worst_nxt;
  assign o_bit_we      = (state_r == ST_COMMIT) || (state_r == ST_FINISH_RD);
  assign o_bit_dir     = (state_r == ST_COMMIT) && (step_r == STEP_WRITE);
  assign o_bit_index   = index_r;
  assign o_bit_tap     = centre;
  assign o_bit_low     = centre - bit_lo;
  assign o_bit_high    = bit_hi - centre;
  assign o_look_index  = index_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_busy_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r != ST_IDLE) |-> o_busy);

  a_done_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_init_done && o_error));

  a_op_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_op_valid && !i_op_ready |=> o_op_valid && $stable(
      o_op
  ));

  a_index_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) index_r <= LAST_BIT);

  // Taps of a sweep point change only while none of its accesses is in flight
  a_set_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_phyctl.valid |-> i_op_ready);

  a_commit_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit_r |-> (state_r == ST_MRS));

  a_commit_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == ST_COMMIT) |-> found[index_r]);
`endif

endmodule
