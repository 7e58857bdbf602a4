// =============================================================================
// cou_wbuf.sv : write buffer, RMW merge and write-data launch
// =============================================================================

module cou_wbuf
  import cou_pkg::*;
  import cou_secded_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input short_tck_t i_wl,
    input logic       i_ecc_en,

    // Piece writes from the ports and maintenance
    input  logic      [NUM_REQS-1:0] i_wr_valid,
    input  wb_slot_t  [NUM_REQS-1:0] i_wr_slot,
    input  axi_data_t [NUM_REQS-1:0] i_wr_data,
    input  axi_strb_t [NUM_REQS-1:0] i_wr_strb,
    output logic      [NUM_REQS-1:0] o_wr_ready,

    // Write commands granted this cycle
    input logic  i_wr_issue_valid,
    input logic  i_wr_issue_phase,
    input wtag_t i_wr_issue_tag,

    // Read-modify-write read data
    input logic       i_rmw_valid,
    input rmw_idx_t   i_rmw_idx,
    input axi_data_t  i_rmw_data,
    input word_mask_t i_rmw_bad,

    // Launch toward cou_phy_if, one cycle ahead of the PHY
    output logic       o_wdata_valid,
    output logic       o_wdata_phase,
    output phy_data_t  o_wdata,
    output word_mask_t o_wmask,

    // Slot release
    output logic     o_free_valid,
    output wb_slot_t o_free_slot,

    // A granted write has not launched its data yet
    output logic o_wr_inflight
);

  // Launch queue depth covers WL up to 2 * LAUNCH_DEPTH tCK
  localparam int LAUNCH_DEPTH = 32;
  localparam int LAUNCH_PTR_W = $clog2(LAUNCH_DEPTH);
  localparam int TIME_W = 8;
  localparam int SLOT_W = AXI_DATA_W + AXI_STRB_W;
  localparam int WORD_BYTES = WORD_W / 8;
  localparam int MIN_WL = 6;
  localparam int READ_AHEAD = 2;

  typedef logic [TIME_W-1:0] cycle_t;
  typedef logic [LAUNCH_PTR_W-1:0] launch_ptr_t;
  typedef logic [LAUNCH_PTR_W:0] launch_count_t;
  typedef logic [SHORT_T_W:0] tck_sum_t;

  typedef struct packed {
    cycle_t read_at;
    logic   phase;
    wtag_t  tag;
  } launch_t;

  // ===========================================================================
  // Cycle count
  // ===========================================================================
  cycle_t now_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r <= '0;
    end else begin
      now_r <= now_r + cycle_t'(1);
    end
  end

  // ===========================================================================
  // Piece write arbitration
  // ===========================================================================
  logic      [NUM_REQS-1:0] grant;
  req_id_t                  last_r;
  req_id_t                  last_nxt;
  logic                     wr_any;
  wb_slot_t                 wr_slot;
  axi_data_t                wr_data;
  axi_strb_t                wr_strb;

  // Round robin: requesters after the last one served come first
  always_comb begin
    logic [NUM_REQS-1:0] after_last;
    logic [NUM_REQS-1:0] pool;
    for (int r = 0; r < NUM_REQS; r++) begin
      after_last[r] = (req_id_t'(r) > last_r);
    end
    pool     = ((i_wr_valid & after_last) != '0) ? (i_wr_valid & after_last) : i_wr_valid;
    grant    = pool & ~(pool - NUM_REQS'(1));
    last_nxt = last_r;
    for (int r = 0; r < NUM_REQS; r++) begin
      if (grant[r]) begin
        last_nxt = req_id_t'(r);
      end
    end
  end

  always_comb begin
    wr_slot = '0;
    wr_data = '0;
    wr_strb = '0;
    for (int r = 0; r < NUM_REQS; r++) begin
      if (grant[r]) begin
        wr_slot = wr_slot | i_wr_slot[r];
        wr_data = wr_data | i_wr_data[r];
        wr_strb = wr_strb | i_wr_strb[r];
      end
    end
  end

  assign wr_any     = |grant;
  assign o_wr_ready = grant;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_r <= req_id_t'(NUM_REQS - 1);
    end else begin
      last_r <= last_nxt;
    end
  end

  // Write stage
  logic                  ram_we_r;
  wb_slot_t              ram_waddr_r;
  logic     [SLOT_W-1:0] ram_wdata_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ram_we_r <= 1'b0;
    end else begin
      ram_we_r <= wr_any;
    end
  end

  always_ff @(posedge i_clk) begin
    if (wr_any) begin
      ram_waddr_r <= wr_slot;
      ram_wdata_r <= {wr_strb, wr_data};
    end
  end

  // ===========================================================================
  // Launch queue
  // ===========================================================================
  launch_t       launch_q       [LAUNCH_DEPTH];
  launch_ptr_t   launch_head_r;
  launch_ptr_t   launch_tail_r;
  launch_count_t launch_count_r;
  launch_t       launch_in;
  launch_t       launch_head;
  logic          launch_pop;
  cycle_t        launch_offset;

  // The burst is read READ_AHEAD cycles before o_wdata presents it
  always_comb begin
    launch_offset     = cycle_t'((tck_sum_t'(i_wl) + tck_sum_t'(i_wr_issue_phase)) >> 1);
    launch_in.read_at = now_r + launch_offset - cycle_t'(READ_AHEAD);
    launch_in.phase   = i_wr_issue_phase ^ i_wl[0];
    launch_in.tag     = i_wr_issue_tag;
  end

  assign launch_head = launch_q[launch_head_r];
  assign launch_pop  = i_rst_n && (launch_count_r != '0) && (launch_head.read_at == now_r);

  always_ff @(posedge i_clk) begin
    if (i_wr_issue_valid) begin
      launch_q[launch_tail_r] <= launch_in;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      launch_head_r  <= '0;
      launch_tail_r  <= '0;
      launch_count_r <= '0;
    end else begin
      if (i_wr_issue_valid) begin
        launch_tail_r <= launch_tail_r + launch_ptr_t'(1);
      end
      if (launch_pop) begin
        launch_head_r <= launch_head_r + launch_ptr_t'(1);
      end
      launch_count_r <= launch_count_r + launch_count_t'(i_wr_issue_valid)
                        - launch_count_t'(launch_pop);
    end
  end

  // ===========================================================================
  // Slot RAM
  // ===========================================================================
  logic [SLOT_W-1:0] ram_rdata;
  logic              ram_we;

  // Hold the RAM still until the first reset edge has cleared the write stage
  assign ram_we = ram_we_r && i_rst_n;

  cou_ram_1r1w #(
      .DEPTH(WB_SLOTS),
      .WIDTH(SLOT_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_we   (ram_we),
      .i_waddr(ram_waddr_r),
      .i_wdata(ram_wdata_r),
      .i_re   (launch_pop),
      .i_raddr(launch_head.tag.slot),
      .o_rdata(ram_rdata)
  );

  // ===========================================================================
  // Read stage
  // ===========================================================================
  logic     read_valid_r;
  logic     read_phase_r;
  wb_slot_t read_slot_r;
  logic     read_merge_r;
  rmw_idx_t read_rmw_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= 1'b0;
    end else begin
      read_valid_r <= launch_pop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (launch_pop) begin
      read_phase_r <= launch_head.phase;
      read_slot_r  <= launch_head.tag.slot;
      read_merge_r <= launch_head.tag.merge;
      read_rmw_r   <= launch_head.tag.rmw;
    end
  end

  // The RAM output register holds the slot from here on, so the slot can be
  // rewritten from this cycle.
  assign o_free_valid = read_valid_r;
  assign o_free_slot  = read_slot_r;

  // ===========================================================================
  // Merge slots
  // ===========================================================================
  axi_data_t  rmw_data_r[RMW_SLOTS];
  word_mask_t rmw_bad_r [RMW_SLOTS];

  always_ff @(posedge i_clk) begin
    if (i_rmw_valid) begin
      rmw_data_r[i_rmw_idx] <= i_rmw_data;
      rmw_bad_r[i_rmw_idx]  <= i_rmw_bad;
    end
  end

  // ===========================================================================
  // Merge stage
  // ===========================================================================
  axi_data_t  slot_data;
  axi_strb_t  slot_strb;
  axi_data_t  old_data;
  word_mask_t old_bad;
  axi_data_t  merged;
  word_mask_t mask_nxt;
  word_mask_t poison_nxt;

  assign slot_data = ram_rdata[AXI_DATA_W-1:0];
  assign slot_strb = ram_rdata[SLOT_W-1:AXI_DATA_W];
  assign old_data  = rmw_data_r[read_rmw_r];
  assign old_bad   = rmw_bad_r[read_rmw_r];

  always_comb begin
    for (int b = 0; b < AXI_STRB_W; b++) begin
      if (slot_strb[b] || !read_merge_r) begin
        merged[8*b+:8] = slot_data[8*b+:8];
      end else begin
        merged[8*b+:8] = old_data[8*b+:8];
      end
    end
    for (int w = 0; w < NUM_WORDS; w++) begin
      logic [WORD_BYTES-1:0] strobes;
      strobes       = slot_strb[WORD_BYTES*w+:WORD_BYTES];
      mask_nxt[w]   = (strobes == '0);
      poison_nxt[w] = i_ecc_en && read_merge_r && old_bad[w] && (strobes != '0) && (strobes != '1);
    end
  end

  logic       launch_valid_r;
  logic       launch_phase_r;
  axi_data_t  launch_data_r;
  word_mask_t launch_mask_r;
  word_mask_t launch_poison_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      launch_valid_r <= 1'b0;
    end else begin
      launch_valid_r <= read_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_valid_r) begin
      launch_phase_r  <= read_phase_r;
      launch_data_r   <= merged;
      launch_mask_r   <= mask_nxt;
      launch_poison_r <= poison_nxt;
    end
  end

  // ===========================================================================
  // Check bytes and launch
  // ===========================================================================
  for (genvar w = 0; w < NUM_WORDS; w++) begin : g_word
    logic [CHECK_W-1:0] check;

    cou_secded_enc u_enc (
        .i_data (launch_data_r[WORD_W*w+:WORD_W]),
        .o_check(check)
    );

    assign o_wdata[(WORD_W+CHECK_W)*w+:WORD_W+CHECK_W] = {
      check ^ (launch_poison_r[w] ? POISON_FLIP : '0), launch_data_r[WORD_W*w+:WORD_W]
    };
  end

  assign o_wdata_valid = launch_valid_r;
  assign o_wr_inflight = (launch_count_r != '0) || read_valid_r || launch_valid_r;
  assign o_wdata_phase = launch_phase_r;
  assign o_wmask       = launch_mask_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic partial_any;

  always_comb begin
    partial_any = 1'b0;
    for (int w = 0; w < NUM_WORDS; w++) begin
      partial_any = partial_any || (!mask_nxt[w] && (slot_strb[WORD_BYTES*w+:WORD_BYTES] != '1));
    end
  end

  cycle_t launch_slack;
  logic   launch_late;
  logic   launch_slot_legal;
  logic   wl_legal;

  assign launch_slack      = launch_head.read_at - now_r;
  assign launch_late       = (launch_count_r != '0) && launch_slack[TIME_W-1];
  assign launch_slot_legal = (launch_head.tag.slot < wb_slot_t'(WB_SLOTS));
  assign wl_legal          = (i_wl >= short_tck_t'(MIN_WL));

  // Piece write handshake
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant));
  a_grant_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (grant & ~i_wr_valid) == '0);

  logic     [NUM_REQS-1:0] stalled_r;
  wb_slot_t [NUM_REQS-1:0] stalled_slot_r;
  wb_slot_t [NUM_REQS-1:0] owner_offset;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stalled_r <= '0;
    end else begin
      stalled_r <= i_wr_valid & ~o_wr_ready;
    end
    stalled_slot_r <= i_wr_slot;
  end

  always_comb begin
    for (int r = 0; r < NUM_REQS; r++) begin
      owner_offset[r] = i_wr_slot[r] - wb_base(req_id_t'(r));
    end
  end

  for (genvar r = 0; r < NUM_REQS; r++) begin : g_req_check
    a_wr_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) stalled_r[r] |-> i_wr_valid[r]);
    a_wr_hold_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) stalled_r[r] |-> i_wr_slot[r] == stalled_slot_r[r]);
    a_wr_owner :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid[r] |-> owner_offset[r] < wb_slot_t'(WB_PORT_SLOTS));
  end

  // A partially strobed word without a merge would lose its old bytes
  a_partial_needs_merge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    read_valid_r && !read_merge_r |-> !partial_any);

  // Launch queue
  a_wl_min :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_issue_valid |-> wl_legal);
  a_launch_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr_issue_valid |-> launch_count_r < launch_count_t'(LAUNCH_DEPTH));
  a_launch_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) launch_pop |-> launch_count_r != '0);
  // A head past its read time means two launches met in one cycle or the
  // queue is too shallow for WL
  a_launch_late :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !launch_late);
  a_inflight_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_issue_valid |=> o_wr_inflight);
  a_inflight_launch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wdata_valid |-> o_wr_inflight);
  a_launch_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) launch_pop |-> launch_slot_legal);
`endif

endmodule
