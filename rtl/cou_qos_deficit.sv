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

    // Refill of the previous cycle
    output logic o_refill
);

  // A requester has one deficit for the whole channel, charged by admissions
  // on either pseudo-channel, so a port whose requests fall unevenly on the
  // two keeps its share. Both arbiters may charge the same requester in one
  // cycle on the same cover, so a deficit can go below zero by up to two
  // costs.
  //
  // A refill happens in a cycle in which a weighted requester has an eligible
  // head on either pseudo-channel and no eligible weighted head on either is
  // covered. A row head that only waits for its VBA counts as eligible here,
  // so from a deficit cap of 64 a covered row head can hold the refill back
  // until its VBA frees. Every weighted requester then gains weight x
  // quantum, at most the deficit cap, and the sum is clamped to the cap.
  //
  // A requester admitted a row request holds the refill back for ROW_HOLD
  // cycles while its deficit still covers another row. A port whose rows
  // alternate between the pseudo-channels under one ID shows its next row
  // head only a few cycles after each admission, and a refill in that gap
  // would clip its unspent deficit at the cap while the lighter ports gain
  // their full amount. Admission is not held, since an uncovered head is
  // still admitted when no covered one can be.
  //
  // The grants and the refill come at the end of the admission path, so the
  // balance of every charge outcome, with and without the refill, is prepared
  // from this cycle's deficit and head kinds and registered. The grants and
  // the refill are registered beside them and select the deficit and its
  // cover in the next cycle. The cover flags thus follow every admission up
  // to the previous cycle, as the arbiters need, and leave a select of flops.

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int DEF_W = DEFICIT_W + 2;
  localparam int ROW_COST = ROW_BEATS;

  // Cycles a row admission holds the refill back
  localparam int ROW_HOLD = 4;
  localparam int ROW_HOLD_W = $clog2(ROW_HOLD + 1);

  // Charge outcomes: none, pseudo-channel 0 only, 1 only, both
  localparam int NUM_CHARGES = 4;

  // Amounts a cycle's charges can take: 0, 1, 2, 64, 65 and 128
  localparam int NUM_TAKES = 6;
  localparam int TAKE_1 = 1;
  localparam int TAKE_2 = 2;
  localparam int TAKE_ROW = 3;
  localparam int TAKE_ROW_1 = 4;
  localparam int TAKE_ROW_2 = 5;

  localparam logic signed [DEF_W-1:0] DEF_MIN = -(DEF_W'(1) <<< DEFICIT_W);

  typedef logic signed [DEF_W-1:0] deficit_t;

  // Deficit with its cover flags for row and column heads
  typedef logic [DEF_W+1:0] balance_t;

  // ===========================================================================
  // Signals
  // ===========================================================================
  logic     [ NUM_REQS-1:0][   WEIGHT_W-1:0]      weight_r;
  logic     [QUANTUM_W-1:0]                       quantum_r;
  logic     [DEFICIT_W-1:0]                       cap_r;
  logic     [ NUM_REQS-1:0]                       weighted;
  logic                                           refill;
  logic                                           refill_r;
  logic     [ NUM_REQS-1:0][  DEFICIT_W-1:0]      refill_amount_r;
  logic     [ NUM_REQS-1:0][ ROW_HOLD_W-1:0]      row_hold_r;
  logic     [ NUM_REQS-1:0]                       row_granted;
  logic     [ NUM_REQS-1:0]                       row_hold;

  // Balances of every outcome, and the outcome that selects one
  balance_t [ NUM_REQS-1:0][NUM_CHARGES-1:0][1:0] balance_r;
  balance_t [ NUM_REQS-1:0][NUM_CHARGES-1:0][1:0] balance_nxt;
  logic     [ NUM_REQS-1:0][     NUM_PC-1:0]      charge_r;
  logic     [ NUM_REQS-1:0]                       topped_r;

  // Deficit of this cycle and its cover
  balance_t [ NUM_REQS-1:0]                       balance_now;
  deficit_t [ NUM_REQS-1:0]                       deficit_now;
  logic     [ NUM_REQS-1:0]                       cover_col;
  logic     [ NUM_REQS-1:0]                       cover_row;
  logic     [ NUM_REQS-1:0][     NUM_PC-1:0]      charge;

  // Balances after each amount, plain and topped up by the refill
  balance_t [ NUM_REQS-1:0][  NUM_TAKES-1:0]      take_plain;
  balance_t [ NUM_REQS-1:0][  NUM_TAKES-1:0]      take_topped;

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
  // Deficit of this cycle
  // ===========================================================================
  // Selected by last cycle's charges and refill, AND-OR so that only the
  // select follows the registers
  always_comb begin
    for (int r = 0; r < NUM_REQS; r++) begin
      balance_now[r] = '0;
      for (int c = 0; c < NUM_CHARGES; c++) begin
        balance_now[r] = balance_now[r] |
            ({$bits(balance_t) {(charge_r[r] == 2'(c)) && !topped_r[r]}} & balance_r[r][c][0]) |
            ({$bits(balance_t) {(charge_r[r] == 2'(c)) && topped_r[r]}} & balance_r[r][c][1]);
      end
      {cover_row[r], cover_col[r], deficit_now[r]} = balance_now[r];
    end
  end

  assign o_cover_col = cover_col;
  assign o_cover_row = cover_row;

  // ===========================================================================
  // Outcomes of this cycle
  // ===========================================================================
  // Every amount is taken from the deficit ahead of the head kinds, which
  // only select the amount of each charge outcome.
  always_comb begin
    for (int r = 0; r < NUM_REQS; r++) begin
      deficit_t taken[NUM_TAKES];
      taken[0]          = deficit_now[r];
      taken[TAKE_1]     = sat_low(deficit_now[r] - deficit_t'(1));
      taken[TAKE_2]     = sat_low(deficit_now[r] - deficit_t'(2));
      taken[TAKE_ROW]   = sat_low(deficit_now[r] - deficit_t'(ROW_COST));
      taken[TAKE_ROW_1] = sat_low(deficit_now[r] - deficit_t'(ROW_COST + 1));
      taken[TAKE_ROW_2] = sat_low(deficit_now[r] - deficit_t'(2 * ROW_COST));
      for (int t = 0; t < NUM_TAKES; t++) begin
        take_plain[r][t]  = with_cover(taken[t]);
        take_topped[r][t] = with_cover(add_refill(taken[t], refill_amount_r[r], cap_r));
      end
    end
  end

  always_comb begin
    for (int r = 0; r < NUM_REQS; r++) begin
      logic row0;
      logic row1;
      row0 = i_head_row[0][r];
      row1 = i_head_row[1][r];
      for (int f = 0; f < 2; f++) begin
        balance_t [NUM_TAKES-1:0] take;
        take = (f == 0) ? take_plain[r] : take_topped[r];
        balance_nxt[r][0][f] = take[0];
        balance_nxt[r][1][f] = choose(row0, take[TAKE_ROW], take[TAKE_1]);
        balance_nxt[r][2][f] = choose(row1, take[TAKE_ROW], take[TAKE_1]);
        balance_nxt[r][3][f] = choose(row0 && row1, take[TAKE_ROW_2],
                                      choose(row0 || row1, take[TAKE_ROW_1], take[TAKE_2]));
      end
    end
  end

  // ===========================================================================
  // Refill and charges
  // ===========================================================================
  always_comb begin
    for (int r = 0; r < NUM_REQS; r++) begin
      weighted[r] = (weight_r[r] != '0);
      for (int pc = 0; pc < NUM_PC; pc++) begin
        charge[r][pc] = weighted[r] && i_grant[pc][r];
      end
    end
  end

  // Refill hold after a row admission
  always_comb begin
    for (int r = 0; r < NUM_REQS; r++) begin
      row_granted[r] = (i_grant[0][r] && i_head_row[0][r]) || (i_grant[1][r] && i_head_row[1][r]);
      row_hold[r]    = (row_hold_r[r] != '0) && weighted[r] && cover_row[r];
    end
  end

  assign refill   = (|i_want) && !(|i_able) && !(|row_hold);
  assign o_refill = refill_r;

  // ===========================================================================
  // Registers
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      balance_r       <= '0;
      charge_r        <= '0;
      topped_r        <= '0;
      refill_r        <= 1'b0;
      refill_amount_r <= '0;
      row_hold_r      <= '0;
    end else begin
      balance_r <= balance_nxt;
      charge_r  <= charge;
      topped_r  <= weighted & {NUM_REQS{refill}};
      refill_r  <= refill;

      for (int r = 0; r < NUM_REQS; r++) begin
        if (row_granted[r]) begin
          row_hold_r[r] <= ROW_HOLD_W'(ROW_HOLD);
        end else if (row_hold_r[r] != '0) begin
          row_hold_r[r] <= row_hold_r[r] - 1'b1;
        end
      end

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

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // Deficit stays inside its range, and the cover flags follow it
  for (genvar r = 0; r < NUM_REQS; r++) begin : g_deficit_check
    a_deficit_range :
    assert property (
      @(posedge i_clk) disable iff (!i_rst_n)
      (deficit_now[r] >= DEF_MIN) && (deficit_now[r] <= deficit_t'({DEFICIT_W{1'b1}})));

    a_cover_flags :
    assert property (
      @(posedge i_clk) disable iff (!i_rst_n)
      (cover_col[r] == (deficit_now[r] >= deficit_t'(1)))
      && (cover_row[r] == (deficit_now[r] >= deficit_t'(ROW_COST))));

    // Every charge is applied in the cycle after its grant
    a_charge_applied :
    assert property (
      @(posedge i_clk) disable iff (!i_rst_n)
      (charge[r] != '0)
      |=> (deficit_now[r] < $past(
        deficit_now[r]
    )) || ($past(
        deficit_now[r]
    ) == DEF_MIN) || topped_r[r]);
  end

  // Able heads are eligible weighted heads
  a_able_wanted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_able & ~i_want) == '0);
`endif

endmodule
