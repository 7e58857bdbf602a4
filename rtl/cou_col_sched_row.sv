// =============================================================================
// cou_col_sched_row.sv : row command pick and offer
// =============================================================================

module cou_col_sched_row
  import cou_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Row commands wanted per bank, registered by stage 1
    input logic [NUM_BANKS-1:0] i_row_req,
    input logic [NUM_BANKS-1:0] i_row_act,
    input logic [NUM_BANKS-1:0] i_row_need,
    input logic [NUM_BANKS-1:0] i_settled,
    input logic [NUM_BANKS-1:0] i_bank_block,

    // Readiness per bank
    input logic [NUM_BANKS-1:0] i_ready_act,
    input logic [NUM_BANKS-1:0] i_ready_pre,

    // Column command on offer
    input logic  i_col_valid,
    input bank_t i_col_bank,

    // ACT targets
    input logic [RD_ENTRIES-1:0]                 i_act_rd,
    input logic [ NUM_BANKS-1:0][RD_ENTRIES-1:0] i_rd_in_bank,
    input row_t [RD_ENTRIES-1:0]                 i_rd_row,
    input logic [WR_ENTRIES-1:0]                 i_act_wr,
    input logic [ NUM_BANKS-1:0][WR_ENTRIES-1:0] i_wr_in_bank,
    input row_t [WR_ENTRIES-1:0]                 i_wr_row,

    // Offer
    output row_cmd_t o_row_cmd,
    input  logic     i_grant,
    output logic     o_granted
);

  logic     [ NUM_BANKS-1:0]                row_base;
  logic     [ NUM_BANKS-1:0]                row_act_ok;
  logic     [ NUM_BANKS-1:0]                row_pre_ok;
  logic     [ NUM_BANKS-1:0]                row_ok;
  logic     [ NUM_BANKS-1:0]                row_above;
  logic     [ NUM_BANKS-1:0][NUM_BANKS-1:0] row_before;
  logic     [RD_ENTRIES-1:0][NUM_BANKS-1:0] act_rd_bank;
  logic     [WR_ENTRIES-1:0][NUM_BANKS-1:0] act_wr_bank;
  logic     [ NUM_BANKS-1:0]                row_new_oh;
  logic                                     row_new_valid;
  bank_t                                    row_new_bank;
  row_t                                     act_row;
  row_cmd_t                                 row_new;
  row_cmd_t                                 row_offer_r;
  bank_t                                    rr_r;

  // ---------------------------------------------------------------------------
  // Row candidates
  // ---------------------------------------------------------------------------
  // A bank with a column offer in flight gets no row command, and refresh
  // or row-path precharges go first. A needed bank may be opened again.
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      row_base[b] = i_row_req[b] && i_settled[b]
                  && !(row_offer_r.valid && (row_offer_r.bank == bank_t'(b)))
                  && !(i_col_valid && (i_col_bank == bank_t'(b)));
      row_act_ok[b] = row_base[b] && i_row_act[b] && !i_bank_block[b];
      row_pre_ok[b] = row_base[b] && !i_row_act[b];
      row_ok[b] = (row_act_ok[b] && i_ready_act[b]) || (row_pre_ok[b] && i_ready_pre[b]);
    end
  end

  // The pick order and the ACT targets per bank come from registers, so
  // that only a few AND-OR levels follow the tracker's ready vectors.
  // row_before[b][c] is set when bank c goes ahead of bank b: needed banks
  // first, then round robin from rr_r.
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      row_above[b] = (bank_t'(b) >= rr_r);
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int c = 0; c < NUM_BANKS; c++) begin
        if (i_row_need[c] != i_row_need[b]) begin
          row_before[b][c] = i_row_need[c];
        end else if (row_above[c] != row_above[b]) begin
          row_before[b][c] = row_above[c];
        end else begin
          row_before[b][c] = (c < b);
        end
      end
    end
    for (int e = 0; e < RD_ENTRIES; e++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        act_rd_bank[e][b] = i_act_rd[e] && i_rd_in_bank[b][e];
      end
    end
    for (int j = 0; j < WR_ENTRIES; j++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        act_wr_bank[j][b] = i_act_wr[j] && i_wr_in_bank[b][j];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Winning bank
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      row_new_oh[b] = row_ok[b] && !(|(row_ok & row_before[b]));
    end
    row_new_valid = |row_ok;
    row_new_bank  = '0;
    for (int k = 0; k < BANK_W; k++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (b[k]) begin
          row_new_bank[k] = row_new_bank[k] | row_new_oh[b];
        end
      end
    end
  end

  // ACT row of the winning bank. Only banks with an ACT have a target.
  always_comb begin
    act_row = '0;
    for (int e = 0; e < RD_ENTRIES; e++) begin
      act_row = act_row | (i_rd_row[e] & {ROW_W{|(act_rd_bank[e] & row_new_oh)}});
    end
    for (int j = 0; j < WR_ENTRIES; j++) begin
      act_row = act_row | (i_wr_row[j] & {ROW_W{|(act_wr_bank[j] & row_new_oh)}});
    end
  end

  always_comb begin
    row_new       = '0;
    row_new.valid = row_new_valid;
    row_new.kind  = (|(i_row_act & row_new_oh)) ? CMD_ACT : CMD_PRE;
    row_new.bank  = row_new_bank;
    row_new.row   = act_row;
  end

  // ---------------------------------------------------------------------------
  // Offer
  // ---------------------------------------------------------------------------
  // An offer that is not granted is held until a new candidate replaces it.
  // A held ACT is dropped once its bank is blocked, because it would hold
  // off the precharge.
  assign o_granted = i_grant && row_offer_r.valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_offer_r <= '0;
      rr_r        <= '0;
    end else begin
      if (row_new_valid) begin
        row_offer_r <= row_new;
      end else if (o_granted || ((row_offer_r.kind == CMD_ACT) && i_bank_block[row_offer_r.bank])) begin
        row_offer_r <= '0;
      end
      if (o_granted) begin
        rr_r <= row_offer_r.bank + bank_t'(1);
      end
    end
  end

  assign o_row_cmd = row_offer_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_row_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_row_cmd.valid |-> (o_row_cmd.kind inside {CMD_ACT, CMD_PRE}));
  a_row_grant_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant |-> o_row_cmd.valid);
  a_row_pick_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(row_new_oh));
`endif

endmodule
