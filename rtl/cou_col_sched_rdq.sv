// =============================================================================
// cou_col_sched_rdq.sv : read entries of the column scheduler
// =============================================================================

module cou_col_sched_rdq
  import cou_pkg::*;
#(
    parameter int PASS_AGE = 128
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic [AGE_W-1:0] i_age_cap,

    // Admission, one cycle after the arbiter
    input  logic i_alloc_valid,
    input  adm_t i_adm,
    output logic o_full,

    // Same-block matches with the admitted request, for the write queue
    output logic [RD_ENTRIES-1:0] o_match,
    input  logic [WR_ENTRIES-1:0] i_wr_match,

    // Grants
    input logic [RD_ENTRIES-1:0] i_issue,
    input logic [WR_ENTRIES-1:0] i_wr_issue,
    input logic [RD_ENTRIES-1:0] i_offered,

    // Bank state
    input logic [NUM_BANKS-1:0] i_bank_open,
    input row_t [NUM_BANKS-1:0] i_bank_row,
    input logic [NUM_BANKS-1:0] i_bank_opened,
    input row_t                 i_opened_row,

    // Entry fields
    output logic     [RD_ENTRIES-1:0] o_valid,
    output bank_t    [RD_ENTRIES-1:0] o_bank,
    output row_t     [RD_ENTRIES-1:0] o_row,
    output col_t     [RD_ENTRIES-1:0] o_col,
    output req_id_t  [RD_ENTRIES-1:0] o_src,
    output rb_slot_t [RD_ENTRIES-1:0] o_slot,
    output probe_t   [RD_ENTRIES-1:0] o_probe,

    // Selection inputs and stage 1 picks
    output logic [RD_ENTRIES-1:0]                 o_hit,
    output logic [RD_ENTRIES-1:0]                 o_elig,
    output logic [RD_ENTRIES-1:0]                 o_live_hit,
    output logic [RD_ENTRIES-1:0]                 o_first_hit,
    output logic [RD_ENTRIES-1:0]                 o_first,
    output logic [RD_ENTRIES-1:0][RD_ENTRIES-1:0] o_older,
    output logic [RD_ENTRIES-1:0]                 o_urgent,
    output logic [RD_ENTRIES-1:0]                 o_aged,

    // Writes that a queued read waits on
    output logic [WR_ENTRIES-1:0] o_wait_on_wr,
    output logic [ NUM_BANKS-1:0] o_bank_valid
);

  logic     [RD_ENTRIES-1:0]                 valid_r;
  bank_t    [RD_ENTRIES-1:0]                 bank_r;
  row_t     [RD_ENTRIES-1:0]                 row_r;
  col_t     [RD_ENTRIES-1:0]                 col_r;
  req_id_t  [RD_ENTRIES-1:0]                 src_r;
  rb_slot_t [RD_ENTRIES-1:0]                 slot_r;
  probe_t   [RD_ENTRIES-1:0]                 probe_r;
  logic     [RD_ENTRIES-1:0][WR_ENTRIES-1:0] dep_r;
  logic     [RD_ENTRIES-1:0]                 hit_r;
  logic     [RD_ENTRIES-1:0][     AGE_W-1:0] age_r;

  logic     [RD_ENTRIES-1:0]                 alloc_oh;
  logic     [RD_ENTRIES-1:0]                 hit_elig;
  logic     [RD_ENTRIES-1:0]                 dep_any;
  logic                                      unused_adm;

  // ---------------------------------------------------------------------------
  // Allocation, block compare and order
  // ---------------------------------------------------------------------------
  cou_col_sched_slots #(
      .ENTRIES(RD_ENTRIES),
      .INDEX_W(RD_ENTRY_W)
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
  // A dependency is recorded on every older write to the block and cleared
  // when that write's WR is granted. The clear applies to the new entry too,
  // so a write granted in the admission cycle leaves no stale bit.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      dep_r   <= '0;
      hit_r   <= '0;
      age_r   <= '0;
    end else begin
      for (int e = 0; e < RD_ENTRIES; e++) begin
        if (alloc_oh[e]) begin
          valid_r[e] <= 1'b1;
          dep_r[e] <= i_wr_match & ~i_wr_issue;
          hit_r[e]   <= i_bank_open[i_adm.req.bank]
                     && (i_bank_row[i_adm.req.bank] == i_adm.req.row_addr);
          age_r[e] <= '0;
        end else begin
          if (i_issue[e]) begin
            valid_r[e] <= 1'b0;
          end
          dep_r[e] <= dep_r[e] & ~i_wr_issue;
          if (i_bank_opened[bank_r[e]]) begin
            hit_r[e] <= (row_r[e] == i_opened_row);
          end else if (!i_bank_open[bank_r[e]]) begin
            hit_r[e] <= 1'b0;
          end
          if (age_r[e] != '1) begin
            age_r[e] <= age_r[e] + AGE_W'(1);
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < RD_ENTRIES; e++) begin
      if (alloc_oh[e]) begin
        bank_r[e]  <= i_adm.req.bank;
        row_r[e]   <= i_adm.req.row_addr;
        col_r[e]   <= i_adm.req.col;
        src_r[e]   <= i_adm.src;
        slot_r[e]  <= i_adm.req.slot[RB_SLOT_W-1:0];
        probe_r[e] <= i_adm.req.probe;
      end
    end
  end

  assign unused_adm = ^{i_adm.req.write,
                        i_adm.req.row,
                        i_adm.req.slot[WB_SLOT_W-1:RB_SLOT_W],
                        i_adm.req.burst,
                        i_adm.req.word_en,
                        i_adm.req.word_partial};

  // ---------------------------------------------------------------------------
  // Stage 1 inputs
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int e = 0; e < RD_ENTRIES; e++) begin
      dep_any[e]    = |dep_r[e];
      o_live_hit[e] = valid_r[e] && hit_r[e] && !dep_any[e];
      o_elig[e]     = valid_r[e] && !i_offered[e] && !dep_any[e];
      hit_elig[e]   = o_elig[e] && hit_r[e];
    end
  end

  // ---------------------------------------------------------------------------
  // Urgency and summaries
  // ---------------------------------------------------------------------------
  // Reads age against the write age cap as well, so the register map is
  // unchanged
  always_comb begin
    for (int e = 0; e < RD_ENTRIES; e++) begin
      o_urgent[e] = valid_r[e] && (age_r[e] > i_age_cap);
      o_aged[e]   = valid_r[e] && (age_r[e] >= AGE_W'(PASS_AGE));
    end
  end

  always_comb begin
    o_wait_on_wr = '0;
    for (int e = 0; e < RD_ENTRIES; e++) begin
      o_wait_on_wr = o_wait_on_wr | (dep_r[e] & {WR_ENTRIES{valid_r[e]}});
    end
  end

  assign o_valid = valid_r;
  assign o_bank  = bank_r;
  assign o_row   = row_r;
  assign o_col   = col_r;
  assign o_src   = src_r;
  assign o_slot  = slot_r;
  assign o_probe = probe_r;
  assign o_hit   = hit_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_issue_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_issue & ~valid_r) == '0);
  a_issue_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_issue & dep_any) == '0);
  a_issue_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_issue));
`endif

endmodule
