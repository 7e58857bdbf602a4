// =============================================================================
// cou_col_sched_wrq.sv : write entries of the column scheduler
// =============================================================================

module cou_col_sched_wrq
  import cou_pkg::*;
#(
    parameter int PASS_AGE = 128
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic [AGE_W-1:0] i_age_cap,

    // Admission, one cycle after the arbiter
    input  logic                i_alloc_valid,
    input  adm_t                i_adm,
    output logic                o_full,
    output logic [WR_ENTRY_W:0] o_count,

    // Same-block matches with the admitted request
    output logic [WR_ENTRIES-1:0] o_match,
    input  logic [RD_ENTRIES-1:0] i_rd_match,

    // Grants
    input logic     [WR_ENTRIES-1:0] i_issue,
    input logic     [WR_ENTRIES-1:0] i_rmw_issue,
    input rmw_idx_t                  i_rmw_idx,
    input logic     [RD_ENTRIES-1:0] i_rd_issue,
    input logic     [WR_ENTRIES-1:0] i_offered,

    // Read-modify-write merge
    input logic      i_rmw_avail,
    input logic      i_merge_valid,
    input wr_entry_t i_merge_entry,

    // Bank state and urgency sources
    input logic [ NUM_BANKS-1:0] i_bank_open,
    input row_t [ NUM_BANKS-1:0] i_bank_row,
    input logic [ NUM_BANKS-1:0] i_bank_opened,
    input row_t                  i_opened_row,
    input logic [ NUM_BANKS-1:0] i_bank_need,
    input logic [WR_ENTRIES-1:0] i_rd_wait_on_wr,

    // Entry fields
    output logic       [WR_ENTRIES-1:0] o_valid,
    output bank_t      [WR_ENTRIES-1:0] o_bank,
    output row_t       [WR_ENTRIES-1:0] o_row,
    output col_t       [WR_ENTRIES-1:0] o_col,
    output req_id_t    [WR_ENTRIES-1:0] o_src,
    output wb_slot_t   [WR_ENTRIES-1:0] o_slot,
    output word_mask_t [WR_ENTRIES-1:0] o_word_en,
    output probe_t     [WR_ENTRIES-1:0] o_probe,
    output logic       [WR_ENTRIES-1:0] o_rmw_read,
    output logic       [WR_ENTRIES-1:0] o_merge,
    output rmw_idx_t   [WR_ENTRIES-1:0] o_rmw_idx,

    // Selection inputs and stage 1 picks
    output logic [WR_ENTRIES-1:0]                 o_hit,
    output logic [WR_ENTRIES-1:0]                 o_elig,
    output logic [WR_ENTRIES-1:0]                 o_live_hit,
    output logic [WR_ENTRIES-1:0]                 o_first_hit,
    output logic [WR_ENTRIES-1:0]                 o_first,
    output logic [WR_ENTRIES-1:0][WR_ENTRIES-1:0] o_older,
    output logic [WR_ENTRIES-1:0]                 o_urgent,
    output logic [WR_ENTRIES-1:0]                 o_aged,
    output logic [ NUM_BANKS-1:0]                 o_bank_valid
);

  logic       [WR_ENTRIES-1:0]                 valid_r;
  bank_t      [WR_ENTRIES-1:0]                 bank_r;
  row_t       [WR_ENTRIES-1:0]                 row_r;
  col_t       [WR_ENTRIES-1:0]                 col_r;
  req_id_t    [WR_ENTRIES-1:0]                 src_r;
  wb_slot_t   [WR_ENTRIES-1:0]                 slot_r;
  word_mask_t [WR_ENTRIES-1:0]                 word_en_r;
  probe_t     [WR_ENTRIES-1:0]                 probe_r;
  logic       [WR_ENTRIES-1:0]                 partial_r;
  logic       [WR_ENTRIES-1:0]                 rd_done_r;
  logic       [WR_ENTRIES-1:0]                 merged_r;
  rmw_idx_t   [WR_ENTRIES-1:0]                 rmw_idx_r;
  logic       [WR_ENTRIES-1:0][RD_ENTRIES-1:0] dep_rd_r;
  logic       [WR_ENTRIES-1:0][WR_ENTRIES-1:0] dep_wr_r;
  logic       [WR_ENTRIES-1:0]                 hit_r;
  logic       [WR_ENTRIES-1:0][     AGE_W-1:0] age_r;
  logic       [WR_ENTRIES-1:0]                 need_seen_r;
  logic       [  WR_ENTRY_W:0]                 count_r;

  logic       [WR_ENTRIES-1:0]                 alloc_oh;
  logic       [WR_ENTRIES-1:0]                 phase_wait;
  logic       [WR_ENTRIES-1:0]                 phase_wr;
  logic       [WR_ENTRIES-1:0]                 can_rmw;
  logic       [WR_ENTRIES-1:0]                 can_wr;
  logic       [WR_ENTRIES-1:0]                 hit_elig;
  logic       [WR_ENTRIES-1:0]                 wait_by_rmw;
  logic       [WR_ENTRIES-1:0]                 dep_wr_any;
  logic       [WR_ENTRIES-1:0]                 dep_rd_any;
  logic                                        unused_adm;

  // ---------------------------------------------------------------------------
  // Allocation, block compare and order
  // ---------------------------------------------------------------------------
  cou_col_sched_slots #(
      .ENTRIES(WR_ENTRIES),
      .INDEX_W(WR_ENTRY_W)
  ) u_slots (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (valid_r),
      .i_bank       (bank_r),
      .i_row        (row_r),
      .i_col        (col_r),
      .i_alloc_valid(i_alloc_valid),
      .i_adm_bank   (i_adm.req.bank),
      .i_adm_row    (i_adm.req.row_addr),
      .i_adm_col    (i_adm.req.col),
      .o_full       (o_full),
      .o_alloc      (alloc_oh),
      .o_match      (o_match),
      .i_hit_set    (hit_elig),
      .i_set        (o_elig),
      .o_first_hit  (o_first_hit),
      .o_first      (o_first),
      .o_older      (o_older),
      .o_bank_valid (o_bank_valid)
  );

  // ---------------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------------
  // A write waits for every older read (WAR) and write (WAW) of its block.
  // The read of a read-modify-write waits for the older writes only.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r     <= '0;
      partial_r   <= '0;
      rd_done_r   <= '0;
      merged_r    <= '0;
      rmw_idx_r   <= '0;
      dep_rd_r    <= '0;
      dep_wr_r    <= '0;
      hit_r       <= '0;
      age_r       <= '0;
      need_seen_r <= '0;
    end else begin
      for (int j = 0; j < WR_ENTRIES; j++) begin
        if (alloc_oh[j]) begin
          valid_r[j] <= 1'b1;
          partial_r[j] <= |i_adm.req.word_partial;
          rd_done_r[j] <= 1'b0;
          merged_r[j] <= 1'b0;
          dep_rd_r[j] <= i_rd_match & ~i_rd_issue;
          dep_wr_r[j] <= o_match & ~i_issue;
          hit_r[j]       <= i_bank_open[i_adm.req.bank]
                         && (i_bank_row[i_adm.req.bank] == i_adm.req.row_addr);
          age_r[j] <= '0;
          need_seen_r[j] <= 1'b0;
        end else begin
          if (i_issue[j]) begin
            valid_r[j] <= 1'b0;
          end
          if (i_rmw_issue[j]) begin
            rd_done_r[j] <= 1'b1;
            rmw_idx_r[j] <= i_rmw_idx;
          end
          if (i_merge_valid && (i_merge_entry == wr_entry_t'(j))) begin
            merged_r[j] <= 1'b1;
          end
          dep_rd_r[j] <= dep_rd_r[j] & ~i_rd_issue;
          dep_wr_r[j] <= dep_wr_r[j] & ~i_issue;
          if (i_bank_opened[bank_r[j]]) begin
            hit_r[j] <= (row_r[j] == i_opened_row);
          end else if (!i_bank_open[bank_r[j]]) begin
            hit_r[j] <= 1'b0;
          end
          if (age_r[j] != '1) begin
            age_r[j] <= age_r[j] + AGE_W'(1);
          end
          if (valid_r[j] && i_bank_need[bank_r[j]]) begin
            need_seen_r[j] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < WR_ENTRIES; j++) begin
      if (alloc_oh[j]) begin
        bank_r[j]    <= i_adm.req.bank;
        row_r[j]     <= i_adm.req.row_addr;
        col_r[j]     <= i_adm.req.col;
        src_r[j]     <= i_adm.src;
        slot_r[j]    <= i_adm.req.slot;
        word_en_r[j] <= i_adm.req.word_en;
        probe_r[j]   <= i_adm.req.probe;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_r + (WR_ENTRY_W + 1)'(i_alloc_valid) - (WR_ENTRY_W + 1)'(|i_issue);
    end
  end

  assign unused_adm = ^{i_adm.req.write, i_adm.req.row, i_adm.req.burst};

  // ---------------------------------------------------------------------------
  // Stage 1 inputs
  // ---------------------------------------------------------------------------
  // A write whose merge read has issued still counts as a live hit, so the
  // bank stays open for its WR.
  always_comb begin
    for (int j = 0; j < WR_ENTRIES; j++) begin
      dep_wr_any[j] = |dep_wr_r[j];
      dep_rd_any[j] = |dep_rd_r[j];
      o_rmw_read[j] = partial_r[j] && !rd_done_r[j];
      phase_wait[j] = partial_r[j] && rd_done_r[j] && !merged_r[j];
      phase_wr[j]   = !partial_r[j] || merged_r[j];
      can_rmw[j]    = o_rmw_read[j] && !dep_wr_any[j] && i_rmw_avail;
      can_wr[j]     = phase_wr[j] && !dep_wr_any[j] && !dep_rd_any[j];
      o_live_hit[j] = valid_r[j] && hit_r[j] && (can_rmw[j] || can_wr[j] || phase_wait[j]);
      o_elig[j]     = valid_r[j] && !i_offered[j] && (can_rmw[j] || can_wr[j]);
      hit_elig[j]   = o_elig[j] && hit_r[j];
    end
  end

  // ---------------------------------------------------------------------------
  // Urgency and summaries
  // ---------------------------------------------------------------------------
  always_comb begin
    wait_by_rmw = '0;
    for (int j = 0; j < WR_ENTRIES; j++) begin
      wait_by_rmw = wait_by_rmw | (dep_wr_r[j] & {WR_ENTRIES{valid_r[j] && o_rmw_read[j]}});
    end
    for (int j = 0; j < WR_ENTRIES; j++) begin
      o_urgent[j] = valid_r[j]
                  && (i_rd_wait_on_wr[j] || wait_by_rmw[j] || need_seen_r[j]
                      || (age_r[j] > i_age_cap));
      o_aged[j] = valid_r[j] && (age_r[j] >= AGE_W'(PASS_AGE));
    end
  end

  assign o_valid   = valid_r;
  assign o_bank    = bank_r;
  assign o_row     = row_r;
  assign o_col     = col_r;
  assign o_src     = src_r;
  assign o_slot    = slot_r;
  assign o_word_en = word_en_r;
  assign o_probe   = probe_r;
  assign o_merge   = partial_r;
  assign o_rmw_idx = rmw_idx_r;
  assign o_hit     = hit_r;
  assign o_count   = count_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_issue_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((i_issue | i_rmw_issue) & ~valid_r) == '0);
  a_issue_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_issue & (dep_wr_any | dep_rd_any)) == '0);
  a_rmw_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_rmw_issue & dep_wr_any) == '0);
  a_issue_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((i_issue & ~phase_wr) | (i_rmw_issue & ~o_rmw_read)) == '0);
  a_issue_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_issue | i_rmw_issue));
  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) == $countones(valid_r));
  a_merge_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_merge_valid |-> phase_wait[i_merge_entry]);
`endif

endmodule
