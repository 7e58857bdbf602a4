// =============================================================================
// cou_maint_port.sv : maintenance accesses of one pseudo-channel
// =============================================================================

module cou_maint_port
  import cou_pkg::*;
  import cou_maint_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Operation from the training engine or drift tracker
    input  logic      i_op_valid,
    input  maint_op_t i_op,
    output logic      o_idle,
    output logic      o_streaming,
    output logic      o_done,
    output dq_mask_t  o_pass,
    output dq_mask_t  o_inverted,
    output logic      o_burst,
    output logic      o_quiet,

    // Result of each streamed read, with the number it was requested with
    output logic     o_ret_valid,
    output result_t  o_ret_result,
    output dq_mask_t o_ret_pass,

    // Maintenance requester of the arbiter
    output logic o_req_valid,
    output req_t o_req,
    input  logic i_req_grant,

    // Maintenance region of the write buffer
    output logic      o_wb_valid,
    output wb_slot_t  o_wb_slot,
    output axi_data_t o_wb_data,
    output axi_strb_t o_wb_strb,
    input  logic      i_wb_ready,
    input  logic      i_wb_free_valid,
    input  wb_slot_t  i_wb_free_slot,

    // Raw maintenance read data and the slot it was requested with
    input logic      i_maint_valid,
    input phy_data_t i_maint_data,
    input rb_slot_t  i_maint_slot
);

  localparam int SETTLE_CYCLES = 2;
  localparam int PENDING_W = 4;
  localparam int READY_SLOTS = DRIFT_SETS;
  localparam logic [WB_SLOT_W-WB_OFFSET_W-1:0] MAINT_REGION = (WB_SLOT_W - WB_OFFSET_W)'(MAINT_REQ);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_REQ_WRITE,
    ST_REQ_READ,
    ST_WAIT
  } state_e;

  typedef logic [WB_OFFSET_W-1:0] offset_t;
  typedef logic [PENDING_W-1:0] pending_t;

  // ===========================================================================
  // Operation sequence
  // ===========================================================================
  state_e    state_r;
  state_e    state_nxt;
  maint_op_t op_r;
  logic      second_r;
  logic      slot_ready;
  offset_t   use_r;
  pending_t  pending_r;
  logic      read_grant;
  logic      write_grant;
  logic      accumulate;
  logic      op_ready;
  logic      op_take;
  logic      op_take_r;
  logic      burst_r;

  // A streamed operation hands over to the next one in the cycle of its
  // grant, so the requester shows a head in every cycle of a round's group.
  // The port is then ready again through the grant. The operation source
  // makes that ready itself from o_idle, o_streaming and the grant, so that
  // no path runs from the grant through this unit to its outputs.
  logic      stream_next;

  assign read_grant  = (state_r == ST_REQ_READ) && i_req_grant;
  assign write_grant = (state_r == ST_REQ_WRITE) && i_req_grant;
  assign stream_next = op_r.stream && (read_grant || write_grant);
  assign op_ready    = (state_r == ST_IDLE) || stream_next;
  assign op_take     = op_ready && i_op_valid;
  assign o_idle      = (state_r == ST_IDLE);
  assign o_streaming = op_r.stream && ((state_r == ST_REQ_READ) || (state_r == ST_REQ_WRITE));

  // The grant arrives at the end of the admission path, so the burst count
  // and the result reset of a new operation take registered copies of it
  assign o_burst     = burst_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_take_r <= 1'b0;
      burst_r   <= 1'b0;
    end else begin
      op_take_r <= op_take;
      burst_r   <= read_grant || write_grant;
    end
  end

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      ST_IDLE: begin
        if (i_op_valid) begin
          state_nxt = (i_op.kind == OP_READ) ? ST_REQ_READ : ST_REQ_WRITE;
        end
      end
      ST_REQ_WRITE: begin
        if (i_req_grant) begin
          if (op_r.stream && i_op_valid) begin
            state_nxt = (i_op.kind == OP_READ) ? ST_REQ_READ : ST_REQ_WRITE;
          end else if (op_r.stream) begin
            state_nxt = ST_IDLE;
          end else begin
            state_nxt = (op_r.kind == OP_WRITE) ? ST_WAIT : ST_REQ_READ;
          end
        end
      end
      ST_REQ_READ: begin
        if (stream_next && i_op_valid) begin
          state_nxt = (i_op.kind == OP_READ) ? ST_REQ_READ : ST_REQ_WRITE;
        end else if (i_req_grant && (second_r || !op_r.two_reads || op_r.kind != OP_READ)) begin
          state_nxt = op_r.stream ? ST_IDLE : ST_WAIT;
        end
      end
      ST_WAIT: begin
        if (pending_r == '0) begin
          state_nxt = ST_IDLE;
        end
      end
      default: state_nxt = ST_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r  <= ST_IDLE;
      op_r     <= '0;
      second_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      if (read_grant) begin
        second_r <= 1'b1;
      end
      if (op_take) begin
        op_r     <= i_op;
        second_r <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Write-buffer slots of the maintenance region
  // ===========================================================================
  // P is written ahead into the next READY_SLOTS slots, so a group of probe
  // writes finds its data in place and is requested in consecutive cycles.
  // Slots are filled, settled and used in order: filled up to alloc_r,
  // settled up to settled_r and requested up to use_r.
  offset_t                      alloc_r;
  offset_t                      settled_r;
  logic    [ SETTLE_CYCLES-1:0] fill_age_r;
  logic    [WB_MAINT_SLOTS-1:0] busy_r;
  offset_t                      filled;
  logic                         fill;

  assign filled     = alloc_r - use_r;
  assign o_wb_valid = (filled < offset_t'(READY_SLOTS)) && !busy_r[alloc_r];
  assign o_wb_slot  = wb_base(req_id_t'(MAINT_REQ)) | wb_slot_t'(alloc_r);
  assign o_wb_data  = PATTERN_DATA;
  assign o_wb_strb  = '1;
  assign fill       = o_wb_valid && i_wb_ready;
  assign slot_ready = (use_r != settled_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_r    <= '0;
      settled_r  <= '0;
      use_r      <= '0;
      fill_age_r <= '0;
      busy_r     <= '0;
    end else begin
      fill_age_r <= {fill_age_r[SETTLE_CYCLES-2:0], fill};
      if (fill_age_r[SETTLE_CYCLES-1]) begin
        settled_r <= settled_r + offset_t'(1);
      end
      if (write_grant) begin
        use_r <= use_r + offset_t'(1);
      end
      if (fill) begin
        alloc_r         <= alloc_r + offset_t'(1);
        busy_r[alloc_r] <= 1'b1;
      end
      if (i_wb_free_valid && (i_wb_free_slot[WB_SLOT_W-1:WB_OFFSET_W] == MAINT_REGION)) begin
        busy_r[i_wb_free_slot[WB_OFFSET_W-1:0]] <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Request to the arbiter
  // ===========================================================================
  always_comb begin
    o_req = '0;
    o_req.write = (state_r == ST_REQ_WRITE);
    o_req.row = 1'b0;
    o_req.bank = op_r.member ? MAINT_BANK_B : MAINT_BANK_A;
    o_req.row_addr = MAINT_ROW;
    o_req.col = op_r.col + col_t'(second_r && op_r.kind == OP_READ);
    o_req.slot = (state_r == ST_REQ_WRITE) ? (wb_base(req_id_t'(MAINT_REQ)) | wb_slot_t'(use_r)) :
        wb_slot_t'(op_r.result);
    o_req.word_en = '1;
    o_req.word_partial = '0;
    o_req.probe = (state_r == ST_REQ_READ && op_r.kind == OP_WRITE_READ) ? PROBE_MAIN : op_r.probe;
  end

  assign o_req_valid = ((state_r == ST_REQ_WRITE) && slot_ready) || (state_r == ST_REQ_READ);

  // ===========================================================================
  // Returned data compare
  // ===========================================================================
  logic      ret_valid_r;
  phy_data_t ret_data_r;
  result_t   ret_result_r;
  dq_mask_t  ret_pass;
  dq_mask_t  ret_inverted;
  phy_data_t expected;

  assign expected = op_r.pattern_mode ? PATTERN_BURST : READBACK_BURST;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ret_valid_r <= 1'b0;
    end else begin
      ret_valid_r <= i_maint_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_maint_valid) begin
      ret_data_r   <= i_maint_data;
      ret_result_r <= result_t'(i_maint_slot);
    end
  end

  // A bit passes when no beat differs, and is inverted when every beat does
  always_comb begin
    phy_data_t diff;
    dq_mask_t  any_diff;
    dq_mask_t  all_diff;
    diff     = ret_data_r ^ expected;
    any_diff = '0;
    all_diff = '1;
    for (int w = 0; w < NUM_WORDS; w++) begin
      any_diff = any_diff | diff[DQ_BITS*w+:DQ_BITS];
      all_diff = all_diff & diff[DQ_BITS*w+:DQ_BITS];
    end
    ret_pass     = ~any_diff;
    ret_inverted = all_diff;
  end

  assign accumulate   = ret_valid_r && (pending_r != '0);

  // Streamed reads
  assign o_ret_valid  = accumulate && op_r.stream;
  assign o_ret_result = ret_result_r;
  assign o_ret_pass   = ret_pass;
  assign o_quiet      = (state_r == ST_IDLE) && (pending_r == '0) && !ret_valid_r;

  logic unused_slot;
  assign unused_slot = ^i_maint_slot[RB_SLOT_W-1:RESULT_W];

  // A taken operation clears the results a cycle late. The first return of
  // a waited operation comes after its grant, so it is never folded in before
  // the clear. Returns of a streamed operation are read from o_ret_pass.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r  <= '0;
      o_pass     <= '1;
      o_inverted <= '1;
      o_done     <= 1'b0;
    end else begin
      pending_r <= pending_r + pending_t'(read_grant) - pending_t'(accumulate);
      o_done    <= (state_r == ST_WAIT) && (pending_r == '0) && !o_done;
      if (op_take_r || accumulate) begin
        o_pass     <= (op_take_r ? '1 : o_pass) & (accumulate ? ret_pass : '1);
        o_inverted <= (op_take_r ? '1 : o_inverted) & (accumulate ? ret_inverted : '1);
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_req_valid && !i_req_grant |=> o_req_valid && $stable(
      o_req
  ));

  a_no_stray_return :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ret_valid_r |-> pending_r != '0);

  a_pending_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_r <= pending_t'(DRIFT_RESULTS));

  // A streamed round and a waited operation never share the port
  a_no_mixed_ops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    op_take && !i_op.stream |-> pending_r == '0);

  // The late clear of a waited operation's results loses no return
  a_clear_before_return :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    op_take_r && !op_r.stream |-> !accumulate);

  // A write is requested only with settled data in its slot
  a_write_slot_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_grant |-> slot_ready);

  a_ready_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (filled <= offset_t'(READY_SLOTS)) && (offset_t'(settled_r - use_r) <= filled));

  a_wb_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wb_valid |-> !busy_r[o_wb_slot[WB_OFFSET_W-1:0]]);

  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> !o_done);
`endif

endmodule
