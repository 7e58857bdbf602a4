// =============================================================================
// cou_rdpath.sv : read capture, realignment, SECDED and routing
// =============================================================================

module cou_rdpath
  import cou_pkg::*;
#(
    parameter int PC = 0
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic [RDLAT_W-1:0] i_rd_lat,
    input logic               i_ecc_en,

    // PHY read data
    input lane_mask_t i_phy_rdata_valid,
    input phy_data_t  i_phy_rdata,

    // Read commands granted this cycle
    input logic  i_rd_issue_valid,
    input rtag_t i_rd_issue_tag,

    // Return-buffer write
    output logic      o_rb_valid,
    output req_id_t   o_rb_port,
    output rb_slot_t  o_rb_slot,
    output axi_data_t o_rb_data,
    output logic      o_rb_err,

    // Read-modify-write data
    output logic       o_rmw_valid,
    output rmw_idx_t   o_rmw_idx,
    output axi_data_t  o_rmw_data,
    output word_mask_t o_rmw_bad,

    // Maintenance compare
    output logic      o_maint_valid,
    output phy_data_t o_maint_data,

    // Error reporting
    output ecc_event_t       o_ecc_event,
    output logic       [3:0] o_ecc_corr_inc,
    output logic       [3:0] o_ecc_uncorr_inc,
    output logic             o_gate_error,

    // A granted read has not been captured yet
    output logic o_rd_inflight
);

  // The tag queue holds one read a cycle for the largest RD_LAT plus the gate
  // slack. A lane queue holds early lane data for up to the largest RD_LAT.
  localparam int TAG_DEPTH = 128;
  localparam int TAG_PTR_W = $clog2(TAG_DEPTH);
  localparam int LANE_DEPTH = 64;
  localparam int LANE_PTR_W = $clog2(LANE_DEPTH);
  localparam int LANE_W = NUM_WORDS * LANE_BEAT_W;
  localparam int CODE_W = WORD_W + CHECK_W;
  localparam int RTAG_W = $bits(rtag_t);
  localparam int TIME_W = 8;
  localparam int GATE_SLACK = 8;
  localparam int DISCARD_W = 7;
  localparam int RECOVERY_W = $clog2(RECOVERY_CYCLES + 1);
  localparam int COUNT_INC_W = 4;
  localparam int PHY_READ_PIPE = 2;

  typedef logic [TIME_W-1:0] cycle_t;
  typedef logic [TAG_PTR_W-1:0] tag_ptr_t;
  typedef logic [TAG_PTR_W:0] tag_count_t;
  typedef logic [LANE_PTR_W-1:0] lane_ptr_t;
  typedef logic [LANE_PTR_W:0] lane_count_t;
  typedef logic [DISCARD_W-1:0] discard_t;
  typedef logic [LANE_W-1:0] lane_data_t;
  typedef logic [TIME_W:0] age_t;
  typedef logic [$clog2(NUM_WORDS)-1:0] word_idx_t;

  // ===========================================================================
  // Cycle count and recovery window
  // ===========================================================================
  cycle_t                  now_r;
  logic   [RECOVERY_W-1:0] recovery_r;
  logic                    recovering;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r      <= '0;
      recovery_r <= RECOVERY_W'(RECOVERY_CYCLES);
    end else begin
      now_r <= now_r + cycle_t'(1);
      if (recovery_r != '0) begin
        recovery_r <= recovery_r - RECOVERY_W'(1);
      end
    end
  end

  assign recovering = (recovery_r != '0);

  // ===========================================================================
  // Tag queue
  // ===========================================================================
  logic       push_valid_r;
  rtag_t      push_tag_r;
  cycle_t     stamp_r       [TAG_DEPTH];
  tag_ptr_t   tag_head_r;
  tag_ptr_t   tag_tail_r;
  tag_count_t tag_count_r;
  logic       head_valid;
  cycle_t     head_age;
  logic       latency_met;
  logic       gate_due;
  logic       release_burst;
  logic       gate_error;
  rtag_t      release_tag;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      push_valid_r <= 1'b0;
    end else begin
      push_valid_r <= i_rd_issue_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_issue_valid) begin
      push_tag_r <= i_rd_issue_tag;
    end
  end

  // Stamp each read with its PHY command cycle
  always_ff @(posedge i_clk) begin
    if (push_valid_r) begin
      stamp_r[tag_tail_r] <= now_r;
    end
  end

  cou_ram_1r1w #(
      .DEPTH(TAG_DEPTH),
      .WIDTH(RTAG_W)
  ) u_tag_ram (
      .i_clk  (i_clk),
      .i_we   (push_valid_r),
      .i_waddr(tag_tail_r),
      .i_wdata(push_tag_r),
      .i_re   (head_valid),
      .i_raddr(tag_head_r),
      .o_rdata(release_tag)
  );

  assign head_valid    = (tag_count_r != '0);
  assign o_rd_inflight = push_valid_r || head_valid;
  assign head_age      = now_r - stamp_r[tag_head_r];
  assign latency_met   = (age_t'(head_age) >= age_t'(i_rd_lat));
  assign gate_due      = (age_t'(head_age) >= age_t'(i_rd_lat) + age_t'(GATE_SLACK));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_head_r  <= '0;
      tag_tail_r  <= '0;
      tag_count_r <= '0;
    end else begin
      if (push_valid_r) begin
        tag_tail_r <= tag_tail_r + tag_ptr_t'(1);
      end
      if (release_burst) begin
        tag_head_r <= tag_head_r + tag_ptr_t'(1);
      end
      tag_count_r <= tag_count_r + tag_count_t'(push_valid_r) - tag_count_t'(release_burst);
    end
  end

  // ===========================================================================
  // Input register
  // ===========================================================================
  // Every RAM pin is driven by flops of this unit and never by a port,
  // because the macro clock arrives late through the tree and a path from a
  // port to a RAM input cannot meet hold. The valids are used at the port,
  // so a burst is still released in the cycle its last lane arrives.
  lane_data_t lane_in  [NUM_LANES];
  lane_data_t lane_in_r[NUM_LANES];

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      for (int w = 0; w < NUM_WORDS; w++) begin
        lane_in[l][LANE_BEAT_W*w+:LANE_BEAT_W] = i_phy_rdata[CODE_W*w+LANE_BEAT_W*l+:LANE_BEAT_W];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < NUM_LANES; l++) begin
      if (i_phy_rdata_valid[l]) begin
        lane_in_r[l] <= lane_in[l];
      end
    end
  end

  // ===========================================================================
  // Lane capture
  // ===========================================================================
  // A lane queue keeps its older entries in the lane RAM and its newest in
  // the input register (staged_r). An arrival that is not released at once
  // is written from the register to the RAM in the next cycle.
  lane_data_t  lane_ram     [NUM_LANES];
  lane_count_t lane_count_r [NUM_LANES];
  lane_ptr_t   lane_head_r  [NUM_LANES];
  lane_ptr_t   lane_tail_r  [NUM_LANES];
  discard_t    discard_r    [NUM_LANES];
  lane_mask_t  staged_r;
  lane_mask_t  arrive;
  lane_mask_t  late;
  lane_mask_t  fresh;
  lane_mask_t  stored;
  lane_mask_t  held;
  lane_mask_t  present;
  lane_mask_t  lane_pop;
  lane_mask_t  lane_unstage;
  lane_mask_t  lane_bypass;
  lane_mask_t  lane_missing;
  lane_mask_t  lane_commit;

  // Data of reads issued before the reset can still arrive, so drop it all.
  // A lane still owed to a burst that timed out takes the next arrival on
  // that lane, which is the late data of that burst.
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      arrive[l]  = i_phy_rdata_valid[l] && !recovering;
      late[l]    = arrive[l] && (discard_r[l] != '0);
      fresh[l]   = arrive[l] && (discard_r[l] == '0);
      stored[l]  = (lane_count_r[l] != '0);
      held[l]    = stored[l] || staged_r[l];
      present[l] = held[l] || fresh[l];
    end
  end

  assign release_burst = head_valid && ((latency_met && (&present)) || gate_due);
  assign gate_error    = head_valid && gate_due && !(&present);

  // The oldest lane data is in the RAM, else in the input register, else at
  // the port
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      lane_pop[l]     = release_burst && stored[l];
      lane_unstage[l] = release_burst && !stored[l] && staged_r[l];
      lane_bypass[l]  = release_burst && !held[l] && fresh[l];
      lane_missing[l] = release_burst && !held[l] && !fresh[l];
      lane_commit[l]  = staged_r[l] && !lane_unstage[l];
    end
  end

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    // A staged lane is written even when it is released from the register.
    // Its slot is then left free, and the write enable stays a plain flop.
    cou_ram_1r1w #(
        .DEPTH(LANE_DEPTH),
        .WIDTH(LANE_W)
    ) u_lane_ram (
        .i_clk  (i_clk),
        .i_we   (staged_r[l]),
        .i_waddr(lane_tail_r[l]),
        .i_wdata(lane_in_r[l]),
        .i_re   (stored[l]),
        .i_raddr(lane_head_r[l]),
        .o_rdata(lane_ram[l])
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        staged_r[l]     <= 1'b0;
        lane_head_r[l]  <= '0;
        lane_tail_r[l]  <= '0;
        lane_count_r[l] <= '0;
        discard_r[l]    <= '0;
      end else begin
        staged_r[l] <= fresh[l] && !lane_bypass[l];
        if (lane_commit[l]) begin
          lane_tail_r[l] <= lane_tail_r[l] + lane_ptr_t'(1);
        end
        if (lane_pop[l]) begin
          lane_head_r[l] <= lane_head_r[l] + lane_ptr_t'(1);
        end
        lane_count_r[l] <= lane_count_r[l] + lane_count_t'(lane_commit[l])
                           - lane_count_t'(lane_pop[l]);
        discard_r[l] <= discard_r[l] + discard_t'(lane_missing[l]) - discard_t'(late[l]);
      end
    end
  end

  // ===========================================================================
  // Release stage
  // ===========================================================================
  logic       release_valid_r;
  logic       release_gate_r;
  lane_mask_t release_ram_r;
  lane_mask_t release_staged_r;
  lane_mask_t release_port_r;
  lane_data_t staged_data_r    [NUM_LANES];
  lane_data_t burst_lane       [NUM_LANES];
  phy_data_t  burst;
  logic       correct;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      release_valid_r <= 1'b0;
    end else begin
      release_valid_r <= release_burst;
    end
  end

  // A lane released from the input register is copied out, because the
  // register can take the next arrival on that lane in the same cycle
  always_ff @(posedge i_clk) begin
    if (release_burst) begin
      release_gate_r   <= gate_error;
      release_ram_r    <= lane_pop;
      release_staged_r <= lane_unstage;
      release_port_r   <= lane_bypass;
    end
    for (int l = 0; l < NUM_LANES; l++) begin
      if (lane_unstage[l]) begin
        staged_data_r[l] <= lane_in_r[l];
      end
    end
  end

  // Realign lanes into words
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      if (release_ram_r[l]) begin
        burst_lane[l] = lane_ram[l];
      end else if (release_staged_r[l]) begin
        burst_lane[l] = staged_data_r[l];
      end else if (release_port_r[l]) begin
        burst_lane[l] = lane_in_r[l];
      end else begin
        burst_lane[l] = '0;
      end
    end
    for (int w = 0; w < NUM_WORDS; w++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        burst[CODE_W*w+LANE_BEAT_W*l+:LANE_BEAT_W] = burst_lane[l][LANE_BEAT_W*w+:LANE_BEAT_W];
      end
    end
  end

  assign correct = i_ecc_en && (release_tag.kind != RTAG_MAINT) && !release_gate_r;

  // ===========================================================================
  // SECDED, two stages
  // ===========================================================================
  axi_data_t                               dec_data;
  logic       [NUM_WORDS-1:0][CHECK_W-1:0] dec_check;
  logic       [NUM_WORDS-1:0][CHECK_W-1:0] dec_syndrome;
  word_mask_t                              dec_corrected;
  word_mask_t                              dec_uncorrectable;

  for (genvar w = 0; w < NUM_WORDS; w++) begin : g_word
    cou_secded_dec u_dec (
        .i_clk          (i_clk),
        .i_data         (burst[CODE_W*w+:WORD_W]),
        .i_check        (burst[CODE_W*w+WORD_W+:CHECK_W]),
        .i_correct      (correct),
        .o_data         (dec_data[WORD_W*w+:WORD_W]),
        .o_check        (dec_check[w]),
        .o_syndrome     (dec_syndrome[w]),
        .o_corrected    (dec_corrected[w]),
        .o_uncorrectable(dec_uncorrectable[w])
    );
  end

  // Tag alongside the decoder
  logic  syndrome_valid_r;
  logic  syndrome_gate_r;
  rtag_t syndrome_tag_r;
  logic  decode_valid_r;
  logic  decode_gate_r;
  rtag_t decode_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      syndrome_valid_r <= 1'b0;
      decode_valid_r   <= 1'b0;
    end else begin
      syndrome_valid_r <= release_valid_r;
      decode_valid_r   <= syndrome_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (release_valid_r) begin
      syndrome_gate_r <= release_gate_r;
      syndrome_tag_r  <= release_tag;
    end
    if (syndrome_valid_r) begin
      decode_gate_r <= syndrome_gate_r;
      decode_tag_r  <= syndrome_tag_r;
    end
  end

  // ===========================================================================
  // Error summary
  // ===========================================================================
  word_mask_t                   word_fail;
  word_mask_t                   word_bad;
  word_idx_t                    first_fail;
  logic       [COUNT_INC_W-1:0] corr_count;
  logic       [COUNT_INC_W-1:0] uncorr_count;
  phy_data_t                    raw_burst;

  always_comb begin
    word_fail  = dec_corrected | dec_uncorrectable;
    word_bad   = decode_gate_r ? '1 : dec_uncorrectable;
    first_fail = '0;
    for (int w = NUM_WORDS - 1; w >= 0; w--) begin
      if (word_fail[w]) begin
        first_fail = word_idx_t'(w);
      end
    end
    corr_count   = COUNT_INC_W'($countones(dec_corrected));
    uncorr_count = COUNT_INC_W'($countones(dec_uncorrectable));
    for (int w = 0; w < NUM_WORDS; w++) begin
      raw_burst[CODE_W*w+:CODE_W] = {dec_check[w], dec_data[WORD_W*w+:WORD_W]};
    end
  end

  // ===========================================================================
  // Routing
  // ===========================================================================
  logic is_client;
  logic is_rmw;
  logic is_maint;

  assign is_client = decode_valid_r && (decode_tag_r.kind == RTAG_CLIENT);
  assign is_rmw    = decode_valid_r && (decode_tag_r.kind == RTAG_RMW);
  assign is_maint  = decode_valid_r && (decode_tag_r.kind == RTAG_MAINT);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rb_valid        <= 1'b0;
      o_rmw_valid       <= 1'b0;
      o_maint_valid     <= 1'b0;
      o_ecc_event.valid <= 1'b0;
      o_ecc_corr_inc    <= '0;
      o_ecc_uncorr_inc  <= '0;
      o_gate_error      <= 1'b0;
    end else begin
      o_rb_valid        <= is_client;
      o_rmw_valid       <= is_rmw;
      o_maint_valid     <= is_maint;
      o_ecc_event.valid <= decode_valid_r && (word_fail != '0);
      o_ecc_corr_inc    <= decode_valid_r ? corr_count : '0;
      o_ecc_uncorr_inc  <= decode_valid_r ? uncorr_count : '0;
      o_gate_error      <= decode_valid_r && decode_gate_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (is_client) begin
      o_rb_port <= decode_tag_r.src;
      o_rb_data <= dec_data;
      o_rb_err  <= (word_bad != '0);
    end
    if (is_rmw) begin
      o_rmw_idx  <= decode_tag_r.rmw;
      o_rmw_data <= dec_data;
      o_rmw_bad  <= word_bad;
    end
    if (is_maint) begin
      o_maint_data <= raw_burst;
    end

    // A maintenance read returns its access number in the slot
    if (is_client || is_maint) begin
      o_rb_slot <= decode_tag_r.slot;
    end
    if (decode_valid_r) begin
      o_ecc_event.pc            <= 1'(PC);
      o_ecc_event.bank          <= decode_tag_r.bank;
      o_ecc_event.row           <= decode_tag_r.row;
      o_ecc_event.col           <= decode_tag_r.col;
      o_ecc_event.word          <= first_fail;
      o_ecc_event.syndrome      <= dec_syndrome[first_fail];
      o_ecc_event.uncorrectable <= dec_uncorrectable[first_fail];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Queues
  a_tag_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    push_valid_r |-> (tag_count_r < tag_count_t'(TAG_DEPTH)) || release_burst);
  a_inflight_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_issue_valid |=> o_rd_inflight);
  a_inflight_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) release_burst |-> o_rd_inflight);
  a_tag_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) release_burst |-> tag_count_r != '0);

  // A read granted this late in the window returns its data after the window
  a_no_read_in_recovery :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_issue_valid |-> recovery_r <= RECOVERY_W'(PHY_READ_PIPE));

  // Outputs
  logic [2:0] route_valid;

  assign route_valid = {o_rb_valid, o_rmw_valid, o_maint_valid};

  a_one_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(route_valid));
  a_gate_no_ecc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    decode_valid_r && decode_gate_r |-> word_fail == '0);

  // Lanes
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane_check
    a_lane_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lane_commit[l] |-> (lane_count_r[l] < lane_count_t'(LANE_DEPTH)) || lane_pop[l]);
    a_lane_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) lane_pop[l] |-> lane_count_r[l] != '0);
    // Lane data with no read left to own it means the tags and lanes slipped
    a_lane_owned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fresh[l] |-> tag_count_t'(lane_count_r[l]) + tag_count_t'(staged_r[l]) < tag_count_r);
    a_discard_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lane_missing[l] |-> discard_r[l] != '1);
  end
`endif

endmodule
