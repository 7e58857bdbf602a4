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
  // The grants and the refill come at the end of the admission path, so each
  // cycle's charges, costs and refill are registered as they are, with the
  // refill amount and cap they use. The next cycle applies them to the
  // deficit before it computes the cover flags, which therefore follow every
  // admission up to the previous cycle, as the arbiters need.

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int DEF_W = DEFICIT_W + 2;
  localparam int ROW_COST = ROW_BEATS;

  localparam logic signed [DEF_W-1:0] DEF_MIN = -(DEF_W'(1) <<< DEFICIT_W);

  typedef logic signed [DEF_W-1:0] deficit_t;

  // ===========================================================================
  // Signals
  // ===========================================================================
  logic     [ NUM_REQS-1:0][ WEIGHT_W-1:0] weight_r;
  logic     [QUANTUM_W-1:0]                quantum_r;
  logic     [DEFICIT_W-1:0]                cap_r;
  logic     [ NUM_REQS-1:0]                weighted;
  logic                                    refill;
  logic     [ NUM_REQS-1:0][DEFICIT_W-1:0] refill_amount_r;

  // Settled deficit, and last cycle's outcome still to apply
  deficit_t [ NUM_REQS-1:0]                deficit_r;
  logic     [ NUM_REQS-1:0][   NUM_PC-1:0] charge_r;
  logic     [   NUM_PC-1:0][ NUM_REQS-1:0] head_row_r;
  logic     [ NUM_REQS-1:0]                topped_r;
  logic     [ NUM_REQS-1:0][DEFICIT_W-1:0] topped_amount_r;
  logic     [DEFICIT_W-1:0]                topped_cap_r;

  // Deficit of this cycle and its cover
  deficit_t [ NUM_REQS-1:0]                charged;
  deficit_t [ NUM_REQS-1:0]                deficit_now;
  logic     [ NUM_REQS-1:0]                cover_col;
  logic     [ NUM_REQS-1:0]                cover_row;
  logic     [ NUM_REQS-1:0][   NUM_PC-1:0] charge;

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

  // ===========================================================================
  // Deficit of this cycle
  // ===========================================================================
  always_comb begin
    for (int r = 0; r < NUM_REQS; r++) begin
      deficit_t cost0;
      deficit_t cost1;
      cost0 = (!charge_r[r][0]) ? '0 : head_row_r[0][r] ? deficit_t'(ROW_COST) : deficit_t'(1);
      cost1 = (!charge_r[r][1]) ? '0 : head_row_r[1][r] ? deficit_t'(ROW_COST) : deficit_t'(1);
      charged[r] = sat_low(deficit_r[r] - cost0 - cost1);
      deficit_now[r] = topped_r[r] ? add_refill(charged[r], topped_amount_r[r], topped_cap_r) :
          charged[r];
      cover_col[r] = (deficit_now[r] >= deficit_t'(1));
      cover_row[r] = (deficit_now[r] >= deficit_t'(ROW_COST));
    end
  end

  assign o_cover_col = cover_col;
  assign o_cover_row = cover_row;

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

  assign refill   = (|i_want) && !(|i_able);
  assign o_refill = refill;

  // ===========================================================================
  // Registers
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      deficit_r       <= '0;
      charge_r        <= '0;
      topped_r        <= '0;
      topped_amount_r <= '0;
      topped_cap_r    <= '0;
      refill_amount_r <= '0;
    end else begin
      deficit_r       <= deficit_now;
      charge_r        <= charge;
      topped_r        <= weighted & {NUM_REQS{refill}};
      topped_amount_r <= refill_amount_r;
      topped_cap_r    <= cap_r;

      // Weight times quantum, no more than the cap, registered off the
      // refill path. Limiting the amount rather than only the sum keeps a
      // debt below zero from being forgiven by the clamp.
      for (int r = 0; r < NUM_REQS; r++) begin
        refill_amount_r[r] <= (weight_r[r] * quantum_r > cap_r) ? cap_r
                                                                 : DEFICIT_W'(weight_r[r] * quantum_r);
      end
    end
  end

  // Head kinds of every cycle, read only with a charge
  always_ff @(posedge i_clk) begin
    head_row_r <= i_head_row;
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
  // Deficit stays inside its range
  for (genvar r = 0; r < NUM_REQS; r++) begin : g_deficit_check
    a_deficit_range :
    assert property (
      @(posedge i_clk) disable iff (!i_rst_n)
      (deficit_now[r] >= DEF_MIN) && (deficit_now[r] <= deficit_t'({DEFICIT_W{1'b1}})));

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
