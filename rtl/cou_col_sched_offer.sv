// =============================================================================
// cou_col_sched_offer.sv : stage 2 column pick and offer fields
// =============================================================================

module cou_col_sched_offer
  import cou_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Direction chosen for this cycle
    input logic i_dir_write,

    // Read entries
    input logic     [RD_ENTRIES-1:0]                 i_rd_pick,
    input logic     [RD_ENTRIES-1:0]                 i_rd_valid,
    input logic     [RD_ENTRIES-1:0]                 i_rd_offered,
    input bank_t    [RD_ENTRIES-1:0]                 i_rd_bank,
    input logic     [RD_ENTRIES-1:0][ NUM_BANKS-1:0] i_rd_bank_oh,
    input row_t     [RD_ENTRIES-1:0]                 i_rd_row,
    input col_t     [RD_ENTRIES-1:0]                 i_rd_col,
    input req_id_t  [RD_ENTRIES-1:0]                 i_rd_src,
    input rb_slot_t [RD_ENTRIES-1:0]                 i_rd_slot,
    input probe_t   [RD_ENTRIES-1:0]                 i_rd_probe,
    input logic     [RD_ENTRIES-1:0][RD_ENTRIES-1:0] i_rd_older,

    // Write entries
    input logic       [WR_ENTRIES-1:0]                 i_wr_pick,
    input logic       [WR_ENTRIES-1:0]                 i_wr_valid,
    input logic       [WR_ENTRIES-1:0]                 i_wr_offered,
    input bank_t      [WR_ENTRIES-1:0]                 i_wr_bank,
    input logic       [WR_ENTRIES-1:0][ NUM_BANKS-1:0] i_wr_bank_oh,
    input row_t       [WR_ENTRIES-1:0]                 i_wr_row,
    input col_t       [WR_ENTRIES-1:0]                 i_wr_col,
    input req_id_t    [WR_ENTRIES-1:0]                 i_wr_src,
    input wb_slot_t   [WR_ENTRIES-1:0]                 i_wr_slot,
    input word_mask_t [WR_ENTRIES-1:0]                 i_wr_word_en,
    input probe_t     [WR_ENTRIES-1:0]                 i_wr_probe,
    input logic       [WR_ENTRIES-1:0]                 i_wr_rmw_read,
    input logic       [WR_ENTRIES-1:0]                 i_wr_merge,
    input rmw_idx_t   [WR_ENTRIES-1:0]                 i_wr_rmw_idx,
    input logic       [WR_ENTRIES-1:0][WR_ENTRIES-1:0] i_wr_older,

    // Command on offer now
    input logic  i_offer_valid,
    input bank_t i_offer_bank,

    // Readiness per bank
    input logic     [NUM_BANKS-1:0] i_ready_rd,
    input logic     [NUM_BANKS-1:0] i_ready_wr,
    input logic     [NUM_BANKS-1:0] i_bank_free,
    input logic     [NUM_BANKS-1:0] i_bank_ahead,
    input logic                     i_rmw_free_any,
    input rmw_idx_t                 i_rmw_free_idx,

    // New offer
    output logic                       o_valid,
    output col_cmd_t                   o_cmd,
    output logic                       o_rmw,
    output logic      [RD_ENTRIES-1:0] o_rd_sel,
    output logic      [WR_ENTRIES-1:0] o_wr_sel,
    output wr_entry_t                  o_wr_sel_idx
);

  logic       [RD_ENTRIES-1:0][NUM_BANKS-1:0] rd_mask;
  logic       [WR_ENTRIES-1:0][NUM_BANKS-1:0] wr_base;
  logic       [WR_ENTRIES-1:0][NUM_BANKS-1:0] wr_rd_mask;
  logic       [WR_ENTRIES-1:0][NUM_BANKS-1:0] wr_wr_mask;
  logic       [ NUM_BANKS-1:0]                group_held;
  logic       [ NUM_BANKS-1:0]                rd_bank_any;
  logic       [ NUM_BANKS-1:0]                wr_rd_bank_any;
  logic       [ NUM_BANKS-1:0]                wr_wr_bank_any;
  logic                                       rd_other;
  logic                                       wr_other;
  logic       [ NUM_BANKS-1:0]                rd_ready;
  logic       [ NUM_BANKS-1:0]                wr_rd_ready;
  logic       [ NUM_BANKS-1:0]                wr_wr_ready;
  logic                                       rd_lead;
  logic                                       wr_lead;
  logic       [ NUM_BANKS-1:0]                rd_go;
  logic       [ NUM_BANKS-1:0]                wr_rd_go;
  logic       [ NUM_BANKS-1:0]                wr_wr_go;
  logic       [RD_ENTRIES-1:0]                rd_ok;
  logic       [WR_ENTRIES-1:0]                wr_ok;
  bank_t                                      rd_bank;
  row_t                                       rd_row;
  col_t                                       rd_col;
  req_id_t                                    rd_src;
  rb_slot_t                                   rd_slot;
  probe_t                                     rd_probe;
  logic       [WR_ENTRIES-1:0]                wr_sel_rmw;
  logic       [WR_ENTRIES-1:0]                wr_sel_wr;
  bank_t                                      wr_bank;
  row_t                                       wr_row;
  col_t                                       wr_col;
  req_id_t                                    wr_src;
  wb_slot_t                                   wr_slot;
  word_mask_t                                 wr_word_en;
  probe_t                                     wr_probe;
  logic                                       wr_rmw_read;
  logic                                       wr_merge;
  rmw_idx_t                                   wr_rmw_idx;
  bank_t                                      rmw_bank;
  row_t                                       rmw_row;
  col_t                                       rmw_col;
  req_id_t                                    rmw_src;

  // ---------------------------------------------------------------------------
  // Ready candidates
  // ---------------------------------------------------------------------------
  // The entry on offer is masked until its grant is known. The bank of
  // each entry arrives decoded from the parent module, so that synthesis
  // builds one AND-OR behind the late ready vectors rather than a bank
  // multiplexer.
  always_comb begin
    for (int e = 0; e < RD_ENTRIES; e++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        rd_mask[e][b] = i_rd_pick[e] && i_rd_valid[e] && !i_rd_offered[e]
                      && i_rd_bank_oh[e][b] && i_bank_free[b];
      end
    end
    for (int j = 0; j < WR_ENTRIES; j++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        wr_base[j][b]    = i_wr_pick[j] && i_wr_valid[j] && !i_wr_offered[j]
                         && i_wr_bank_oh[j][b] && i_bank_free[b];
        wr_rd_mask[j][b] = wr_base[j][b] && i_wr_rmw_read[j] && i_rmw_free_any;
        wr_wr_mask[j][b] = wr_base[j][b] && !i_wr_rmw_read[j];
      end
    end
  end

  // Bank group of the offer
  //
  // The ready vectors cannot yet see a grant of the command on offer now,
  // so a candidate in its bank group would often be refused for tCCDL and
  // cost a cycle. Banks of other groups go first, and the offer's group is
  // used only when no other group has a ready candidate.
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      group_held[b] = i_offer_valid && (bank_group(i_offer_bank) == bank_group(bank_t'(b)));
    end
    rd_bank_any    = '0;
    wr_rd_bank_any = '0;
    wr_wr_bank_any = '0;
    for (int e = 0; e < RD_ENTRIES; e++) begin
      rd_bank_any = rd_bank_any | rd_mask[e];
    end
    for (int j = 0; j < WR_ENTRIES; j++) begin
      wr_rd_bank_any = wr_rd_bank_any | wr_rd_mask[j];
      wr_wr_bank_any = wr_wr_bank_any | wr_wr_mask[j];
    end
    rd_other = |(rd_bank_any & i_ready_rd & ~group_held);
    wr_other = |(((wr_rd_bank_any & i_ready_rd) | (wr_wr_bank_any & i_ready_wr)) & ~group_held);
    for (int b = 0; b < NUM_BANKS; b++) begin
      rd_ready[b]    = i_ready_rd[b] && !(group_held[b] && rd_other);
      wr_rd_ready[b] = i_ready_rd[b] && !(group_held[b] && wr_other);
      wr_wr_ready[b] = i_ready_wr[b] && !(group_held[b] && wr_other);
    end
  end

  // Banks ahead
  //
  // Among the banks left by the group rule, those that stage 1 put ahead
  // go first. Age order applies within each of the two sets.
  always_comb begin
    rd_lead = |(rd_bank_any & rd_ready & i_bank_ahead);
    wr_lead = |(((wr_rd_bank_any & wr_rd_ready) | (wr_wr_bank_any & wr_wr_ready)) & i_bank_ahead);
    for (int b = 0; b < NUM_BANKS; b++) begin
      rd_go[b]    = rd_ready[b] && !(rd_lead && !i_bank_ahead[b]);
      wr_rd_go[b] = wr_rd_ready[b] && !(wr_lead && !i_bank_ahead[b]);
      wr_wr_go[b] = wr_wr_ready[b] && !(wr_lead && !i_bank_ahead[b]);
    end
  end

  // Ready candidates
  always_comb begin
    for (int e = 0; e < RD_ENTRIES; e++) begin
      rd_ok[e] = |(rd_mask[e] & rd_go);
    end
    for (int j = 0; j < WR_ENTRIES; j++) begin
      wr_ok[j] = |(wr_rd_mask[j] & wr_rd_go) || |(wr_wr_mask[j] & wr_wr_go);
    end
  end

  // ---------------------------------------------------------------------------
  // Oldest ready candidate
  // ---------------------------------------------------------------------------
  cou_col_sched_oldest #(
      .ENTRIES(RD_ENTRIES)
  ) u_rd_sel (
      .i_mask (rd_ok),
      .i_older(i_rd_older),
      .o_first(o_rd_sel)
  );

  cou_col_sched_oldest #(
      .ENTRIES(WR_ENTRIES)
  ) u_wr_sel (
      .i_mask (wr_ok),
      .i_older(i_wr_older),
      .o_first(o_wr_sel)
  );

  // ---------------------------------------------------------------------------
  // Selected fields
  // ---------------------------------------------------------------------------
  always_comb begin
    rd_bank  = '0;
    rd_row   = '0;
    rd_col   = '0;
    rd_src   = '0;
    rd_slot  = '0;
    rd_probe = '0;
    for (int e = 0; e < RD_ENTRIES; e++) begin
      rd_bank  = rd_bank | (i_rd_bank[e] & {BANK_W{o_rd_sel[e]}});
      rd_row   = rd_row | (i_rd_row[e] & {ROW_W{o_rd_sel[e]}});
      rd_col   = rd_col | (i_rd_col[e] & {COL_W{o_rd_sel[e]}});
      rd_src   = rd_src | (i_rd_src[e] & {REQ_W{o_rd_sel[e]}});
      rd_slot  = rd_slot | (i_rd_slot[e] & {RB_SLOT_W{o_rd_sel[e]}});
      rd_probe = rd_probe | (i_rd_probe[e] & {PROBE_W{o_rd_sel[e]}});
    end
  end

  // The write select is split by phase before the AND-ORs, so the merge
  // read and write tags need no multiplexer behind the pick.
  always_comb begin
    for (int j = 0; j < WR_ENTRIES; j++) begin
      wr_sel_rmw[j] = o_wr_sel[j] && i_wr_rmw_read[j];
      wr_sel_wr[j]  = o_wr_sel[j] && !i_wr_rmw_read[j];
    end
  end

  always_comb begin
    o_wr_sel_idx = '0;
    wr_bank      = '0;
    wr_row       = '0;
    wr_col       = '0;
    wr_probe     = '0;
    rmw_bank     = '0;
    rmw_row      = '0;
    rmw_col      = '0;
    rmw_src      = '0;
    wr_src       = '0;
    wr_slot      = '0;
    wr_word_en   = '0;
    wr_merge     = 1'b0;
    wr_rmw_idx   = '0;
    for (int j = 0; j < WR_ENTRIES; j++) begin
      o_wr_sel_idx = o_wr_sel_idx | (wr_entry_t'(j) & {WR_ENTRY_W{o_wr_sel[j]}});
      wr_bank      = wr_bank | (i_wr_bank[j] & {BANK_W{o_wr_sel[j]}});
      wr_row       = wr_row | (i_wr_row[j] & {ROW_W{o_wr_sel[j]}});
      wr_col       = wr_col | (i_wr_col[j] & {COL_W{o_wr_sel[j]}});
      wr_probe     = wr_probe | (i_wr_probe[j] & {PROBE_W{o_wr_sel[j]}});
      rmw_bank     = rmw_bank | (i_wr_bank[j] & {BANK_W{wr_sel_rmw[j]}});
      rmw_row      = rmw_row | (i_wr_row[j] & {ROW_W{wr_sel_rmw[j]}});
      rmw_col      = rmw_col | (i_wr_col[j] & {COL_W{wr_sel_rmw[j]}});
      rmw_src      = rmw_src | (i_wr_src[j] & {REQ_W{wr_sel_rmw[j]}});
      wr_src       = wr_src | (i_wr_src[j] & {REQ_W{wr_sel_wr[j]}});
      wr_slot      = wr_slot | (i_wr_slot[j] & {WB_SLOT_W{wr_sel_wr[j]}});
      wr_word_en   = wr_word_en | (i_wr_word_en[j] & {NUM_WORDS{wr_sel_wr[j]}});
      wr_merge     = wr_merge | (i_wr_merge[j] & wr_sel_wr[j]);
      wr_rmw_idx   = wr_rmw_idx | (i_wr_rmw_idx[j] & {RMW_W{wr_sel_wr[j] && i_wr_merge[j]}});
    end
    wr_rmw_read = |wr_sel_rmw;
  end

  // ---------------------------------------------------------------------------
  // Offer
  // ---------------------------------------------------------------------------
  // A read of a partial write carries the merge index it will own once
  // granted. Client reads of the maintenance requester are tagged so the
  // read path bypasses ECC for them.
  always_comb begin
    o_cmd   = '0;
    o_rmw   = 1'b0;
    o_valid = i_dir_write ? (|wr_ok) : (|rd_ok);
    if (!i_dir_write) begin
      o_cmd.kind      = CMD_RD;
      o_cmd.bank      = rd_bank;
      o_cmd.row       = rd_row;
      o_cmd.col       = rd_col;
      o_cmd.probe     = rd_probe;
      o_cmd.rtag.kind = (rd_src == req_id_t'(MAINT_REQ)) ? RTAG_MAINT : RTAG_CLIENT;
      o_cmd.rtag.src  = rd_src;
      o_cmd.rtag.slot = rd_slot;
      o_cmd.rtag.bank = rd_bank;
      o_cmd.rtag.row  = rd_row;
      o_cmd.rtag.col  = rd_col;
    end else begin
      o_rmw              = wr_rmw_read;
      o_cmd.kind         = wr_rmw_read ? CMD_RD : CMD_WR;
      o_cmd.bank         = wr_bank;
      o_cmd.row          = wr_row;
      o_cmd.col          = wr_col;
      o_cmd.probe        = wr_probe;
      o_cmd.rtag.src     = rmw_src;
      o_cmd.rtag.rmw     = i_rmw_free_idx & {RMW_W{wr_rmw_read}};
      o_cmd.rtag.bank    = rmw_bank;
      o_cmd.rtag.row     = rmw_row;
      o_cmd.rtag.col     = rmw_col;
      o_cmd.wtag.slot    = wr_slot;
      o_cmd.wtag.src     = wr_src;
      o_cmd.wtag.word_en = wr_word_en;
      o_cmd.wtag.merge   = wr_merge;
      o_cmd.wtag.rmw     = wr_rmw_idx;
      if (wr_rmw_read) begin
        o_cmd.rtag.kind = RTAG_RMW;
      end
    end
    o_cmd.valid = o_valid;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_rd_sel_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_rd_sel));
  a_wr_sel_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_wr_sel));
  a_valid_sel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> (i_dir_write ? (o_wr_sel != '0) : (o_rd_sel != '0)));
`endif

endmodule
