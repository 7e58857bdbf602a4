// =============================================================================
// cou_qos_deficit.sv : channel-wide deficits of the QoS arbiters
// =============================================================================

module cou_qos_deficit
  import cou_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Configuration, registered here as in the arbiters
    input qos_cfg_t i_cfg,

    // Heads of each pseudo-channel: row flag (early), weighted heads that are
    // eligible, those of them covered by their deficit, and the grant (late)
    input logic [NUM_PC-1:0][NUM_REQS-1:0] i_head_row,
    input logic [NUM_PC-1:0][NUM_REQS-1:0] i_want,
    input logic [NUM_PC-1:0][NUM_REQS-1:0] i_able,
    input logic [NUM_PC-1:0][NUM_REQS-1:0] i_grant,

    // Deficit cover for a column and a row head, shared by both arbiters
    output logic [NUM_REQS-1:0] o_cover_col,
    output logic [NUM_REQS-1:0] o_cover_row,
    output logic                o_refill
);

  // A requester has one deficit for the whole channel, charged by admissions
  // on either pseudo-channel, so a port whose requests fall unevenly on the
  // two keeps its share. Both arbiters may charge the same requester in one
  // cycle on the same registered cover, so a deficit can go below zero by up
  // to two costs.
  //
  // A refill happens in a cycle in which a weighted requester has an eligible
  // head on either pseudo-channel and no eligible weighted head on either is
  // covered. A row head that only waits for its VBA counts as eligible here,
  // so from a deficit cap of 64 a covered row head can hold the refill back
  // until its VBA frees. Every weighted requester then gains weight x
  // quantum, at most the deficit cap, and the sum is clamped to the cap.

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int DEF_W = DEFICIT_W + 2;
  localparam int ROW_COST = ROW_BEATS;

  // Charge outcomes: none, pseudo-channel 0 only, 1 only, both
  localparam int NUM_CHARGES = 4;

  localparam logic signed [DEF_W-1:0] DEF_MIN = -(DEF_W'(1) <<< DEFICIT_W);

  typedef logic signed [DEF_W-1:0] deficit_t;

  // Deficit with its cover flags for row and column heads
  typedef logic [DEF_W+1:0] balance_t;

  // ===========================================================================
  // Signals
  // ===========================================================================
  logic     [ NUM_REQS-1:0][   WEIGHT_W-1:0] weight_r;
  logic     [QUANTUM_W-1:0]                  quantum_r;
  logic     [DEFICIT_W-1:0]                  cap_r;
  logic     [ NUM_REQS-1:0]                  weighted;
  logic                                      refill;

  deficit_t [ NUM_REQS-1:0]                  deficit_r;
  deficit_t [ NUM_REQS-1:0]                  deficit_nxt;
  logic     [ NUM_REQS-1:0]                  cover_col_r;
  logic     [ NUM_REQS-1:0]                  cover_col_nxt;
  logic     [ NUM_REQS-1:0]                  cover_row_r;
  logic     [ NUM_REQS-1:0]                  cover_row_nxt;
  logic     [ NUM_REQS-1:0][  DEFICIT_W-1:0] refill_amount_r;

  deficit_t [ NUM_REQS-1:0][NUM_CHARGES-1:0] charged;
  balance_t [ NUM_REQS-1:0][NUM_CHARGES-1:0] balance_plain;
  balance_t [ NUM_REQS-1:0][NUM_CHARGES-1:0] balance_topped;
  balance_t [ NUM_REQS-1:0][NUM_CHARGES-1:0] balance_pick;
  logic     [ NUM_REQS-1:0][     NUM_PC-1:0] charge;

  // ===========================================================================
  // Helpers
  // ===========================================================================
  function automatic deficit_t sat_low(deficit_t value);
    return (value < DEF_MIN) ? DEF_MIN : value;
  endfunction

  function automatic deficit_t add_refill(deficit_t value, logic [DEFICIT_W-1:0] amount,
                                          logic [DEFICIT_W-1:0] cap);
    deficit_t sum;
    sum = value + deficit_t'(amount);
    return (sum > deficit_t'(cap)) ? deficit_t'(cap) : sum;
  endfunction

  function automatic balance_t with_cover(deficit_t value);
    return {value >= deficit_t'(ROW_COST), value >= deficit_t'(1), value};
  endfunction

  function automatic balance_t choose(logic pick_first, balance_t first, balance_t second);
    return ({$bits(balance_t) {pick_first}} & first) | ({$bits(balance_t) {!pick_first}} & second);
  endfunction

  // ===========================================================================
  // Refill
  // ===========================================================================
  always_comb begin
    for (int r = 0; r < NUM_REQS; r++) begin
      weighted[r] = (weight_r[r] != '0);
    end
  end

  assign refill   = (|i_want) && !(|i_able);
  assign o_refill = refill;

  // ===========================================================================
  // Outcomes
  // ===========================================================================
  // Every charge outcome, with and without the refill, is prepared from the
  // registered deficit and the head kinds, and the refill and then the grants
  // only select one. The selects are AND-OR so synthesis keeps the adders
  // ahead of the grant.
  always_comb begin
    for (int r = 0; r < NUM_REQS; r++) begin
      deficit_t cost0;
      deficit_t cost1;
      cost0 = i_head_row[0][r] ? deficit_t'(ROW_COST) : deficit_t'(1);
      cost1 = i_head_row[1][r] ? deficit_t'(ROW_COST) : deficit_t'(1);

      charged[r][0] = deficit_r[r];
      charged[r][1] = sat_low(deficit_r[r] - cost0);
      charged[r][2] = sat_low(deficit_r[r] - cost1);
      charged[r][3] = sat_low(deficit_r[r] - cost0 - cost1);

      for (int c = 0; c < NUM_CHARGES; c++) begin
        balance_plain[r][c] = with_cover(charged[r][c]);
        balance_topped[r][c] = with_cover(add_refill(charged[r][c], refill_amount_r[r], cap_r));
        balance_pick[r][c] =
            choose(weighted[r] && refill, balance_topped[r][c], balance_plain[r][c]);
      end
    end
  end

  always_comb begin
    for (int r = 0; r < NUM_REQS; r++) begin
      balance_t no_charge;
      balance_t one_charge;
      for (int pc = 0; pc < NUM_PC; pc++) begin
        charge[r][pc] = weighted[r] && i_grant[pc][r];
      end
      no_charge = choose(charge[r] == 2'b11, balance_pick[r][3], balance_pick[r][0]);
      one_charge = choose(charge[r][0], balance_pick[r][1], balance_pick[r][2]);
      {cover_row_nxt[r], cover_col_nxt[r], deficit_nxt[r]} =
          choose(charge[r][0] ^ charge[r][1], one_charge, no_charge);
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      deficit_r       <= '0;
      cover_col_r     <= '0;
      cover_row_r     <= '0;
      refill_amount_r <= '0;
    end else begin
      deficit_r   <= deficit_nxt;
      cover_col_r <= cover_col_nxt;
      cover_row_r <= cover_row_nxt;

      // Weight times quantum, no more than the cap, registered off the
      // refill path. Limiting the amount rather than only the sum keeps a
      // debt below zero from being forgiven by the clamp.
      for (int r = 0; r < NUM_REQS; r++) begin
        refill_amount_r[r] <= (weight_r[r] * quantum_r > cap_r) ? cap_r
                                                                 : DEFICIT_W'(weight_r[r] * quantum_r);
      end
    end
  end

  // The configuration is loaded in reset as well, so it is current when reset
  // ends.
  logic unused_cfg;
  assign unused_cfg = ^{i_cfg.age_cap, i_cfg.resv_rd, i_cfg.resv_wr, i_cfg.row_age};

  always_ff @(posedge i_clk) begin
    weight_r  <= i_cfg.weight;
    quantum_r <= i_cfg.quantum;
    cap_r     <= i_cfg.deficit_cap;
  end

  assign o_cover_col = cover_col_r;
  assign o_cover_row = cover_row_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // Deficit stays inside its range, and the cover flags follow it
  for (genvar r = 0; r < NUM_REQS; r++) begin : g_deficit_check
    a_deficit_range :
    assert property (
      @(posedge i_clk) disable iff (!i_rst_n)
      (deficit_r[r] >= DEF_MIN) && (deficit_r[r] <= deficit_t'({DEFICIT_W{1'b1}})));

    a_cover_flags :
    assert property (
      @(posedge i_clk) disable iff (!i_rst_n)
      (cover_col_r[r] == (deficit_r[r] >= deficit_t'(1)))
      && (cover_row_r[r] == (deficit_r[r] >= deficit_t'(ROW_COST))));
  end

  // Able heads are eligible weighted heads
  a_able_wanted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_able & ~i_want) == '0);
`endif

endmodule
