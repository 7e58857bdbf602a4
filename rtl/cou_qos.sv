// =============================================================================
// cou_qos.sv : channel admission, two arbiters and their deficits
// =============================================================================

module cou_qos
  import cou_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Configuration and mode
    input qos_cfg_t i_cfg,
    input logic     i_admit_en,
    input logic     i_train_active,

    // Requester heads, per pseudo-channel
    input  logic [NUM_PC-1:0][NUM_REQS-1:0] i_req_valid,
    input  req_t [NUM_PC-1:0][NUM_REQS-1:0] i_req,
    output logic [NUM_PC-1:0][NUM_REQS-1:0] o_req_grant,

    // Admission, per pseudo-channel
    output logic [NUM_PC-1:0] o_adm_valid,
    output adm_t [NUM_PC-1:0] o_adm,

    // Queue credits returned by the back ends
    input logic    [NUM_PC-1:0] i_rd_retire_valid,
    input req_id_t [NUM_PC-1:0] i_rd_retire_src,
    input logic    [NUM_PC-1:0] i_wr_retire_valid,
    input req_id_t [NUM_PC-1:0] i_wr_retire_src,
    input logic    [NUM_PC-1:0] i_row_retire_valid,
    input logic    [NUM_PC-1:0] i_row_retire_write,

    // Row path per pseudo-channel, and VBAs closed by refresh
    input vba_state_e  [NUM_PC-1:0][   NUM_VBAS-1:0] i_vba_state,
    input logic        [NUM_PC-1:0]                  i_token_valid,
    input vba_t        [NUM_PC-1:0]                  i_token_vba,
    input row_entry_t  [NUM_PC-1:0][ROW_QUEUE_N-1:0] i_entry,
    input row_credit_t [NUM_PC-1:0][   NUM_REQS-1:0] i_row_credit,
    input logic        [NUM_PC-1:0][  NUM_PORTS-1:0] i_row_rd_wait,
    input logic        [NUM_PC-1:0][   NUM_VBAS-1:0] i_vba_block,

    // VBAs with a column head held only by row ownership, per pseudo-channel
    output logic [NUM_PC-1:0][NUM_VBAS-1:0] o_col_held
);

  // ===========================================================================
  // Deficits for the channel
  // ===========================================================================
  logic [  NUM_PC-1:0][NUM_REQS-1:0] head_row;
  logic [  NUM_PC-1:0][NUM_REQS-1:0] want;
  logic [  NUM_PC-1:0][NUM_REQS-1:0] able;
  logic [NUM_REQS-1:0]               cover_col;
  logic [NUM_REQS-1:0]               cover_row;
  logic                              unused_refill;

  cou_qos_deficit u_deficit (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_cfg      (i_cfg),
      .i_head_row (head_row),
      .i_want     (want),
      .i_able     (able),
      .i_grant    (o_req_grant),
      .o_cover_col(cover_col),
      .o_cover_row(cover_row),
      .o_refill   (unused_refill)
  );

  // ===========================================================================
  // Arbiters, one per pseudo-channel
  // ===========================================================================
  for (genvar pc = 0; pc < NUM_PC; pc++) begin : g_arb
    cou_qos_arb u_arb (
        .i_clk             (i_clk),
        .i_rst_n           (i_rst_n),
        .i_cfg             (i_cfg),
        .i_admit_en        (i_admit_en),
        .i_train_active    (i_train_active),
        .i_req_valid       (i_req_valid[pc]),
        .i_req             (i_req[pc]),
        .o_req_grant       (o_req_grant[pc]),
        .o_adm_valid       (o_adm_valid[pc]),
        .o_adm             (o_adm[pc]),
        .i_rd_retire_valid (i_rd_retire_valid[pc]),
        .i_rd_retire_src   (i_rd_retire_src[pc]),
        .i_wr_retire_valid (i_wr_retire_valid[pc]),
        .i_wr_retire_src   (i_wr_retire_src[pc]),
        .i_row_retire_valid(i_row_retire_valid[pc]),
        .i_row_retire_write(i_row_retire_write[pc]),
        .i_vba_state       (i_vba_state[pc]),
        .i_token_valid     (i_token_valid[pc]),
        .i_token_vba       (i_token_vba[pc]),
        .i_entry           (i_entry[pc]),
        .i_row_credit      (i_row_credit[pc]),
        .i_row_rd_wait     (i_row_rd_wait[pc]),
        .i_vba_block       (i_vba_block[pc]),
        .i_cover_col       (cover_col),
        .i_cover_row       (cover_row),
        .o_head_row        (head_row[pc]),
        .o_want            (want[pc]),
        .o_able            (able[pc]),
        .o_col_held        (o_col_held[pc])
    );
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Weighted service bound
  // ---------------------------------------------------------------------------
  // A weighted column head that stays eligible on one pseudo-channel, while
  // its requester has no head on the other, is admitted within
  // N + (4D + 1) x ceil(B / A) cycles, with D the deficit cap, W the largest
  // weight, B the debt at the start of the wait and A the refill amount of
  // the requester. N is 4 x (D + 2W) + 2 for a cap below the row cost and
  // 4 x (2D + 2W) + 2 from it on. The conditions are those of fv_qos: the age cap is 0, every valid head has
  // queue space, the configuration is unchanged and no weighted deficit is
  // above the cap. A wait restarts whenever one of them lapses.
  //
  // The debt term is built up one refill period per cycle from the start of
  // the wait, so no divider is needed. While it grows the allowance stays
  // ahead of the wait (N is at least 14 and a period at least 5), so the
  // check fires exactly when the wait passes the bound.
  localparam int WAIT_W = DEFICIT_W + WEIGHT_W + 3;
  localparam int DEBT_W = DEFICIT_W + 2;
  localparam int ALLOW_W = 2 * DEFICIT_W + 8;

  qos_cfg_t                                           cfg_r;
  qos_cfg_t                                           cfg_last_r;
  logic                                               steady;
  logic                                               row_cap;
  logic     [NUM_REQS-1:0]                            deficit_in_cap;
  logic     [WEIGHT_W-1:0]                            weight_max;
  logic     [  NUM_PC-1:0][NUM_REQS-1:0]              space_all;
  logic     [  NUM_PC-1:0][NUM_REQS-1:0]              waiting;
  logic     [NUM_REQS-1:0][  DEBT_W-1:0]              debt_now;
  logic     [NUM_REQS-1:0][  DEBT_W-1:0]              refill_amount;
  logic     [ ALLOW_W-1:0]                            allow_base;
  logic     [ ALLOW_W-1:0]                            refill_period;
  logic     [  NUM_PC-1:0][NUM_REQS-1:0][ WAIT_W-1:0] wait_r;
  logic     [  NUM_PC-1:0][NUM_REQS-1:0][ DEBT_W-1:0] debt_left_r;
  logic     [  NUM_PC-1:0][NUM_REQS-1:0][ALLOW_W-1:0] allow_r;

  always_comb begin
    weight_max = '0;
    for (int r = 0; r < NUM_REQS; r++) begin
      deficit_in_cap[r] = (cfg_r.weight[r] == '0) ||
          (u_deficit.deficit_now[r] <= $signed({2'b00, cfg_r.deficit_cap}));
      if (cfg_r.weight[r] > weight_max) begin
        weight_max = cfg_r.weight[r];
      end
    end
  end

  assign space_all[0] = g_arb[0].u_arb.space_ok | ~i_req_valid[0];
  assign space_all[1] = g_arb[1].u_arb.space_ok | ~i_req_valid[1];

  assign steady = (cfg_r == cfg_last_r) && (cfg_r.age_cap == '0) && (cfg_r.quantum != '0)
               && (cfg_r.deficit_cap != '0) && (space_all == '1) && (deficit_in_cap == '1);

  always_comb begin
    for (int pc = 0; pc < NUM_PC; pc++) begin
      waiting[pc] = {NUM_REQS{steady}} & want[pc] & ~head_row[pc] & ~o_req_grant[pc]
                  & ~i_req_valid[1-pc];
    end
  end

  // Deficit cap at or above the row cost
  assign row_cap = (32'(cfg_r.deficit_cap) >= ROW_BEATS);

  // Bound terms
  always_comb begin
    for (int r = 0; r < NUM_REQS; r++) begin
      debt_now[r] = (u_deficit.deficit_now[r] < 0) ? DEBT_W'(-u_deficit.deficit_now[r]) : '0;
      refill_amount[r] = DEBT_W'(cfg_r.deficit_cap);
      if ((32'(cfg_r.weight[r]) * 32'(cfg_r.quantum)) < 32'(cfg_r.deficit_cap)) begin
        refill_amount[r] = DEBT_W'(32'(cfg_r.weight[r]) * 32'(cfg_r.quantum));
      end
    end
    refill_period = ALLOW_W'(4) * ALLOW_W'(cfg_r.deficit_cap) + ALLOW_W'(1);
    allow_base    = ALLOW_W'(4) * (ALLOW_W'(cfg_r.deficit_cap) + ALLOW_W'(2) * ALLOW_W'(weight_max))
                  + ALLOW_W'(2);
    if (row_cap) begin
      allow_base = allow_base + ALLOW_W'(4) * ALLOW_W'(cfg_r.deficit_cap);
    end
  end

  always_ff @(posedge i_clk) begin
    cfg_r      <= i_cfg;
    cfg_last_r <= cfg_r;
    if (!i_rst_n) begin
      wait_r      <= '0;
      debt_left_r <= '0;
      allow_r     <= '0;
    end else begin
      for (int pc = 0; pc < NUM_PC; pc++) begin
        for (int r = 0; r < NUM_REQS; r++) begin
          if (!waiting[pc][r]) begin
            wait_r[pc][r] <= '0;
          end else begin
            if (wait_r[pc][r] != '1) begin
              wait_r[pc][r] <= wait_r[pc][r] + 1'b1;
            end

            // First cycle loads N and the debt, later cycles add a refill
            // period for each refill amount still owed, and each VBA hold
            if (wait_r[pc][r] == '0) begin
              debt_left_r[pc][r] <= debt_now[r];
              allow_r[pc][r]     <= allow_base;
            end else begin
              if (debt_left_r[pc][r] != '0) begin
                debt_left_r[pc][r] <= (debt_left_r[pc][r] > refill_amount[r])
                                    ? debt_left_r[pc][r] - refill_amount[r] : '0;
              end
              allow_r[pc][r] <= allow_r[pc][r] + ((debt_left_r[pc][r] != '0) ? refill_period : '0);
            end
          end
        end
      end
    end
  end

  for (genvar pc = 0; pc < NUM_PC; pc++) begin : g_service_check
    for (genvar r = 0; r < NUM_REQS; r++) begin : g_req
      a_served_in_bound :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ALLOW_W'(wait_r[pc][r]) <= allow_r[pc][r]);
    end
  end
`endif

endmodule
