// =============================================================================
// cou_qos_arb_sva.sv : bounded service of i_weighted requesters
// =============================================================================

module cou_qos_arb_sva
  import cou_pkg::*;
#(
    parameter int REFILL_HOLD = 64
) (
  input logic                    i_clk,
  input logic                    i_rst_n,
  input qos_cfg_t                i_cfg,
  input logic     [NUM_REQS-1:0] i_eligible,
  input logic     [NUM_REQS-1:0] i_weighted,
  input logic     [NUM_REQS-1:0] i_space_ok,
  input logic     [NUM_REQS-1:0] i_grant
);

  localparam int WAIT_W = DEFICIT_W + 16;

  typedef logic [WAIT_W-1:0] wait_t;

  // ---------------------------------------------------------------------------
  // Service bound
  // ---------------------------------------------------------------------------
  // With the age cap off and room in every queue, a weighted head that stays
  // eligible is admitted within 8 x D + 1 + 4 x (D + 1) x REFILL_HOLD cycles,
  // D being the deficit cap: every other requester spends at most one capped
  // deficit before the refill it waits for and one after it, and holds the
  // refill back after its queue runs empty at most once more than it is
  // admitted. The count restarts whenever a condition lapses or the
  // configuration is rewritten.
  qos_cfg_t                cfg_last_r;
  logic                    quiet;
  wait_t    [NUM_REQS-1:0] wait_r;
  wait_t                   bound;

  assign quiet = (i_cfg.age_cap == '0) && (i_space_ok == '1) && (i_cfg == cfg_last_r);
  assign bound = WAIT_W'(8) * WAIT_W'(i_cfg.deficit_cap) + WAIT_W'(1)
               + WAIT_W'(4) * (WAIT_W'(i_cfg.deficit_cap) + WAIT_W'(1)) * WAIT_W'(REFILL_HOLD);

  always_ff @(posedge i_clk) begin
    cfg_last_r <= i_cfg;
    if (!i_rst_n) begin
      wait_r <= '0;
    end else begin
      for (int r = 0; r < NUM_REQS; r++) begin
        if (quiet && i_eligible[r] && i_weighted[r] && !i_grant[r]) begin
          wait_r[r] <= (wait_r[r] == '1) ? wait_r[r] : wait_r[r] + WAIT_W'(1);
        end else begin
          wait_r[r] <= '0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  for (genvar r = 0; r < NUM_REQS; r++) begin : g_check
    a_served_in_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_r[r] <= bound);
  end

endmodule

bind cou_qos_arb cou_qos_arb_sva #(
    .REFILL_HOLD(REFILL_HOLD)
) u_service_sva (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_cfg     (i_cfg),
    .i_eligible(eligible),
    .i_weighted(weighted),
    .i_space_ok(space_ok),
    .i_grant   (grant)
);
