// =============================================================================
// cou_row_gen_queue.sv : row request entries and next-sequence choice
// =============================================================================

module cou_row_gen_queue
  import cou_pkg::*;
#(
    parameter int NUM_ENTRIES = 2 * ROW_ENTRIES,
    parameter int ROW_PER_VBA = 2,
    parameter int PASS_LIMIT  = 7
) (
    input logic i_clk,
    input logic i_rst_n,

    // Requester weights
    input logic [NUM_REQS-1:0][WEIGHT_W-1:0] i_weight,

    // Admission
    input logic i_adm_valid,
    input adm_t i_adm,

    // VBAs claimed by a held column head
    input logic [NUM_VBAS-1:0] i_col_claim,

    // Choice of the next sequence
    input  logic                   i_choose,
    input  logic [   NUM_VBAS-1:0] i_vba_ready,
    output logic                   o_pick_valid,
    output logic [NUM_ENTRIES-1:0] o_pick,

    // A chosen entry returned before its first activate
    input logic                   i_drop_valid,
    input logic [NUM_ENTRIES-1:0] i_drop,

    // Last column granted
    input logic                   i_retire_valid,
    input logic [NUM_ENTRIES-1:0] i_retire,

    // Entry contents
    output logic     [NUM_ENTRIES-1:0] o_valid,
    output vba_t     [NUM_ENTRIES-1:0] o_vba,
    output row_t     [NUM_ENTRIES-1:0] o_row,
    output wb_slot_t [NUM_ENTRIES-1:0] o_base,
    output req_id_t  [NUM_ENTRIES-1:0] o_src,
    output probe_t   [NUM_ENTRIES-1:0] o_probe,
    output logic     [   NUM_VBAS-1:0] o_pending,
    output logic     [   NUM_VBAS-1:0] o_full
);

  // ===========================================================================
  // Widths
  // ===========================================================================
  // Entries 0 to ROW_ENTRIES-1 hold reads and the rest hold writes.
  localparam int PASS_W = $clog2(PASS_LIMIT + 1);
  localparam int CREDIT_W = WEIGHT_W + 1;

  typedef logic [PASS_W-1:0] pass_t;
  typedef logic [CREDIT_W-1:0] credit_t;

  // ===========================================================================
  // Signals
  // ===========================================================================
  logic     [NUM_ENTRIES-1:0]                  valid_r;
  logic     [NUM_ENTRIES-1:0]                  fresh_r;
  logic     [NUM_ENTRIES-1:0]                  chosen_r;
  vba_t     [NUM_ENTRIES-1:0]                  vba_r;
  row_t     [NUM_ENTRIES-1:0]                  row_r;
  wb_slot_t [NUM_ENTRIES-1:0]                  base_r;
  req_id_t  [NUM_ENTRIES-1:0]                  src_r;
  probe_t   [NUM_ENTRIES-1:0]                  probe_r;
  pass_t    [NUM_ENTRIES-1:0]                  pass_r;

  // older_r[e][j]: entry j was admitted before entry e
  logic     [NUM_ENTRIES-1:0][NUM_ENTRIES-1:0] older_r;

  // first_r[e][j]: entry e is chosen ahead of entry j
  logic     [NUM_ENTRIES-1:0][NUM_ENTRIES-1:0] first_r;
  logic     [NUM_ENTRIES-1:0][NUM_ENTRIES-1:0] first_nxt;

  // rank_r[e][j]: entry e ranks ahead of entry j in the total order that
  // settles a choice first_r leaves open
  logic     [NUM_ENTRIES-1:0][NUM_ENTRIES-1:0] rank_r;
  logic     [NUM_ENTRIES-1:0][NUM_ENTRIES-1:0] rank_nxt;

  logic     [   NUM_REQS-1:0][   WEIGHT_W-1:0] weight_r;
  logic     [NUM_ENTRIES-1:0][   WEIGHT_W-1:0] entry_weight;
  logic     [NUM_ENTRIES-1:0]                  claimed;
  logic     [NUM_ENTRIES-1:0]                  overdue;
  logic     [NUM_ENTRIES-1:0]                  in_credit;

  // Sequences left to each requester in the current round
  credit_t  [   NUM_REQS-1:0]                  credit_r;
  credit_t  [   NUM_REQS-1:0]                  credit_nxt;
  logic     [   NUM_REQS-1:0]                  pick_src;
  logic                                        round_end;

  logic     [NUM_ENTRIES-1:0][NUM_ENTRIES-1:0] same_vba;
  logic     [NUM_ENTRIES-1:0]                  head;
  logic     [NUM_ENTRIES-1:0]                  cand;
  logic     [NUM_ENTRIES-1:0]                  first_pick;
  logic     [NUM_ENTRIES-1:0]                  rank_pick;
  logic     [NUM_ENTRIES-1:0]                  passed;

  logic                                        adm_row;
  logic     [NUM_ENTRIES-1:0]                  free_rd;
  logic     [NUM_ENTRIES-1:0]                  free_wr;
  logic     [NUM_ENTRIES-1:0]                  alloc;

  // ===========================================================================
  // Allocation
  // ===========================================================================
  // The arbiter counts row credits per direction, so a free entry of the
  // request's direction always exists.
  assign adm_row = i_adm_valid && i_adm.req.row;

  always_comb begin
    logic taken_rd;
    logic taken_wr;
    taken_rd = 1'b0;
    taken_wr = 1'b0;
    free_rd  = '0;
    free_wr  = '0;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      if (e < ROW_ENTRIES) begin
        free_rd[e] = !valid_r[e] && !taken_rd;
        taken_rd   = taken_rd || !valid_r[e];
      end else begin
        free_wr[e] = !valid_r[e] && !taken_wr;
        taken_wr   = taken_wr || !valid_r[e];
      end
    end
    alloc = '0;
    if (adm_row) begin
      alloc = i_adm.req.write ? free_wr : free_rd;
    end
  end

  // ===========================================================================
  // Order within a VBA
  // ===========================================================================
  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      for (int j = 0; j < NUM_ENTRIES; j++) begin
        same_vba[e][j] = (vba_r[e] == vba_r[j]);
      end
      head[e] = !(|(valid_r & older_r[e] & same_vba[e]));
    end
  end

  // ===========================================================================
  // Choice
  // ===========================================================================
  // The order is registered one cycle ahead of its use, so an entry becomes
  // a candidate from the second cycle after its admission, and a claim
  // counts from the second cycle after the arbiter shows it. Rows of a
  // claimed VBA go first, in age order, because a read held at admission
  // waits for them. Entries passed PASS_LIMIT times come next, in age order.
  // Between other requesters of different weights, the one with sequences
  // left in the round goes first, and then the heavier one, because a port
  // with few return-buffer slots only reaches its share if its rows do not
  // wait behind lighter ones. Equal weights keep age order.
  //
  // That order is not transitive. An older row of a requester without
  // credit goes ahead of a row of equal weight with credit, that row ahead
  // of a lighter row with credit, and the lighter row ahead of the first one,
  // so every candidate can be passed and none chosen, which stops the row
  // path for good because the credit only changes with a pick. When no
  // candidate is ahead of all the others, the choice falls back to the total
  // order rank_r: claimed rows, then overdue rows, in age order as above,
  // then credit, weight and age in that order. Every choice that the first
  // order makes is kept.
  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      entry_weight[e] = weight_r[src_r[e]];
      claimed[e]      = i_col_claim[vba_r[e]];
      overdue[e]      = (pass_r[e] == pass_t'(PASS_LIMIT));
      in_credit[e]    = (credit_r[src_r[e]] != '0);
    end
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      for (int j = 0; j < NUM_ENTRIES; j++) begin
        if (claimed[e] != claimed[j]) begin
          first_nxt[e][j] = claimed[e];
        end else if (claimed[e]) begin
          first_nxt[e][j] = older_r[j][e];
        end else if (overdue[e] != overdue[j]) begin
          first_nxt[e][j] = overdue[e];
        end else if (!overdue[e] && (entry_weight[e] != entry_weight[j])) begin
          first_nxt[e][j] = (in_credit[e] != in_credit[j]) ? in_credit[e]
                                                            : (entry_weight[e] > entry_weight[j]);
        end else begin
          first_nxt[e][j] = older_r[j][e];
        end
        if (claimed[e] != claimed[j]) begin
          rank_nxt[e][j] = claimed[e];
        end else if (claimed[e]) begin
          rank_nxt[e][j] = older_r[j][e];
        end else if (overdue[e] != overdue[j]) begin
          rank_nxt[e][j] = overdue[e];
        end else if (!overdue[e] && (in_credit[e] != in_credit[j])) begin
          rank_nxt[e][j] = in_credit[e];
        end else if (!overdue[e] && (entry_weight[e] != entry_weight[j])) begin
          rank_nxt[e][j] = (entry_weight[e] > entry_weight[j]);
        end else begin
          rank_nxt[e][j] = older_r[j][e];
        end
      end
    end
  end

  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      cand[e] = valid_r[e] && !fresh_r[e] && !chosen_r[e] && head[e] && i_vba_ready[vba_r[e]];
    end
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      logic beaten;
      logic outranked;
      beaten    = 1'b0;
      outranked = 1'b0;
      for (int j = 0; j < NUM_ENTRIES; j++) begin
        beaten    = beaten || (cand[j] && first_r[j][e]);
        outranked = outranked || (cand[j] && rank_r[j][e]);
      end
      first_pick[e] = cand[e] && !beaten;
      rank_pick[e]  = cand[e] && !outranked;
    end
    o_pick       = {NUM_ENTRIES{i_choose}} & ((|first_pick) ? first_pick : rank_pick);
    o_pick_valid = |o_pick;
  end

  // Candidates older than the chosen entry have been passed once more. An
  // entry passed PASS_LIMIT times goes ahead of every weight, so a light
  // requester's row is never held back for good by a heavy one. Only rows
  // of claimed VBAs still pass it, at most ROW_PER_VBA for each claim.
  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      logic younger_pick;
      younger_pick = 1'b0;
      for (int j = 0; j < NUM_ENTRIES; j++) begin
        younger_pick = younger_pick || (o_pick[j] && older_r[j][e]);
      end
      passed[e] = cand[e] && younger_pick && (pass_r[e] != pass_t'(PASS_LIMIT));
    end
  end

  // ===========================================================================
  // Round credit
  // ===========================================================================
  // A round gives every requester as many sequences as its weight. It ends
  // with a pick while no candidate has credit left, and each requester then
  // gains its weight again, keeping at most one round unused so that a port
  // that briefly had no row queued can catch up. A lowered weight clamps the
  // credit at once. A claimed row is charged like any other while its
  // requester has credit. Without credit it is taken free and the round goes
  // on, because the credit cannot go below zero. This gives the requester at
  // most ROW_PER_VBA sequences beyond its weight for each claim.
  always_comb begin
    pick_src = '0;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      if (o_pick[e]) begin
        pick_src[src_r[e]] = 1'b1;
      end
    end
    round_end = o_pick_valid && !(|(cand & in_credit));
    for (int r = 0; r < NUM_REQS; r++) begin
      credit_t topped;
      credit_t limit;
      limit = {weight_r[r], 1'b0};
      topped = credit_r[r] + credit_t'(weight_r[r]);
      credit_nxt[r] = round_end ? topped : credit_r[r];
      if (credit_nxt[r] > limit) begin
        credit_nxt[r] = limit;
      end
      if (pick_src[r] && (credit_nxt[r] != '0)) begin
        credit_nxt[r] = credit_nxt[r] - 1'b1;
      end
    end
  end

  // ===========================================================================
  // State
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r  <= '0;
      fresh_r  <= '0;
      chosen_r <= '0;
      pass_r   <= '0;
      older_r  <= '0;
      first_r  <= '0;
      rank_r   <= '0;
      weight_r <= '0;
      credit_r <= '0;
    end else begin
      weight_r <= i_weight;
      first_r  <= first_nxt;
      rank_r   <= rank_nxt;
      credit_r <= credit_nxt;
      fresh_r  <= alloc;
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        if (alloc[e]) begin
          valid_r[e]  <= 1'b1;
          chosen_r[e] <= 1'b0;
          pass_r[e]   <= '0;
          older_r[e]  <= valid_r & ~(i_retire_valid ? i_retire : '0);
          for (int j = 0; j < NUM_ENTRIES; j++) begin
            if (j != e) begin
              older_r[j][e] <= 1'b0;
            end
          end
        end else begin
          if (i_retire_valid && i_retire[e]) begin
            valid_r[e]  <= 1'b0;
            chosen_r[e] <= 1'b0;
          end else if (o_pick[e]) begin
            chosen_r[e] <= 1'b1;
          end else if (i_drop_valid && i_drop[e]) begin
            chosen_r[e] <= 1'b0;
          end
          if (passed[e]) begin
            pass_r[e] <= pass_r[e] + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      if (alloc[e]) begin
        vba_r[e]   <= bank_vba(i_adm.req.bank);
        row_r[e]   <= i_adm.req.row_addr;
        base_r[e]  <= i_adm.req.slot;
        src_r[e]   <= i_adm.src;
        probe_r[e] <= i_adm.req.probe;
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  always_comb begin
    o_pending = '0;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      if (valid_r[e]) begin
        o_pending[vba_r[e]] = 1'b1;
      end
    end
  end

  // VBAs holding ROW_PER_VBA requests
  always_comb begin
    for (int v = 0; v < NUM_VBAS; v++) begin
      logic [NUM_ENTRIES-1:0] in_vba;
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        in_vba[e] = valid_r[e] && (vba_r[e] == vba_t'(v));
      end
      o_full[v] = ($countones(in_vba) >= ROW_PER_VBA);
    end
  end

  assign o_valid = valid_r;
  assign o_vba   = vba_r;
  assign o_row   = row_r;
  assign o_base  = base_r;
  assign o_src   = src_r;
  assign o_probe = probe_r;

  // Fields of a row request that the sequence does not use
  logic unused_adm;
  assign unused_adm = ^{i_adm.req.col, i_adm.req.burst, i_adm.req.word_en, i_adm.req.word_partial};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  function automatic int vba_count(vba_t vba);
    int count;
    count = 0;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      if (valid_r[e] && (vba_r[e] == vba)) count++;
    end
    return count;
  endfunction

  // No overflow
  a_adm_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) adm_row |-> $onehot(alloc));

  // At most ROW_PER_VBA requests per VBA
  for (genvar v = 0; v < NUM_VBAS; v++) begin : g_vba_limit
    a_per_vba :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) vba_count(vba_t'(v)) <= ROW_PER_VBA);
  end

  // Order within a VBA: only the oldest entry of a VBA is chosen or retired
  a_pick_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_pick));
  // A candidate is always chosen when the generator asks for one
  a_pick_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_choose && (|cand)) |-> o_pick_valid);
  a_pick_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pick_valid |-> ((o_pick & valid_r & head & ~chosen_r) == o_pick));
  a_retire_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_retire_valid |-> ($onehot(
      i_retire
  ) && ((i_retire & valid_r & head & chosen_r) == i_retire)));
  a_drop_chosen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_drop_valid |-> ($onehot(
      i_drop
  ) && ((i_drop & valid_r & chosen_r) == i_drop)));
  a_one_chosen_per_vba :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((chosen_r & valid_r & ~head) == '0));

  // Claimed rows first: a candidate of a VBA claimed in the previous cycle
  // is passed only by an older row of a claimed VBA
  logic [NUM_VBAS-1:0] claim_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      claim_r <= '0;
    end else begin
      claim_r <= i_col_claim;
    end
  end

  for (genvar e = 0; e < NUM_ENTRIES; e++) begin : g_claim_first
    for (genvar j = 0; j < NUM_ENTRIES; j++) begin : g_pair
      if (e != j) begin : g_other
        a_claim_first :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
          (o_pick[j] && cand[e] && claim_r[vba_r[e]]) |-> (claim_r[vba_r[j]] && older_r[e][j]));
      end
    end
  end

  // Credit never above two rounds of the weight
  for (genvar r = 0; r < NUM_REQS; r++) begin : g_credit
    a_credit_limit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      credit_r[r] <= {1'b0, weight_r[r]} + {1'b0, weight_r[r]});
  end

  // Age order is a strict order over valid entries
  for (genvar e = 0; e < NUM_ENTRIES; e++) begin : g_age
    for (genvar j = 0; j < NUM_ENTRIES; j++) begin : g_pair
      if (e != j) begin : g_other
        a_age_strict :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
          (valid_r[e] && valid_r[j]) |-> (older_r[e][j] != older_r[j][e]));
      end
    end
  end
`endif

endmodule
