// =============================================================================
// cou_row_gen_queue.sv : row request entries and next-sequence choice
// =============================================================================

module cou_row_gen_queue
  import cou_pkg::*;
#(
    parameter int NUM_ENTRIES = 2 * ROW_ENTRIES
) (
    input logic i_clk,
    input logic i_rst_n,

    // Configuration
    input logic [NUM_REQS-1:0][WEIGHT_W-1:0] i_weight,
    input logic [   AGE_W-1:0]               i_row_age,

    // Training
    input logic i_train_busy,

    // Return space of each port
    input logic [NUM_PORTS-1:0] i_rsv_ok,
    input logic [NUM_PORTS-1:0] i_promote,

    // Admission
    input logic i_adm_valid,
    input adm_t i_adm,

    // Column work per VBA: pending, and heads held by row ownership
    input logic [NUM_VBAS-1:0] i_col_busy,
    input logic [NUM_VBAS-1:0] i_col_held,

    // Choice of the next sequence
    input  logic                   i_choose,
    input  logic [   NUM_VBAS-1:0] i_vba_ready,
    output logic                   o_pick_valid,
    output logic [NUM_ENTRIES-1:0] o_pick,
    output logic                   o_pick_first,

    // ACT A of the chosen entry granted
    input logic                   i_start_valid,
    input logic [NUM_ENTRIES-1:0] i_start,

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
    output burst_t   [NUM_ENTRIES-1:0] o_burst,
    output probe_t   [NUM_ENTRIES-1:0] o_probe,
    output logic     [   NUM_VBAS-1:0] o_pending,

    // Aged-row token
    output logic o_token_valid,
    output vba_t o_token_vba,

    // Round credits, and the ports with a row read waiting to be chosen
    output row_credit_t [ NUM_REQS-1:0] o_credit,
    output logic        [NUM_PORTS-1:0] o_rd_wait
);

  // ===========================================================================
  // Widths
  // ===========================================================================
  // Entries 0 to ROW_ENTRIES-1 hold reads and the rest hold writes.
  typedef row_credit_t credit_t;
  typedef logic [AGE_W-1:0] wait_t;

  // Rank key, compared as one number: promoted, round credit, weight
  typedef struct packed {
    logic                promoted;
    logic                in_credit;
    logic [WEIGHT_W-1:0] weight;
  } key_t;

  // ===========================================================================
  // Signals
  // ===========================================================================
  logic     [NUM_ENTRIES-1:0]                  valid_r;
  logic     [NUM_ENTRIES-1:0]                  fresh_r;
  logic     [NUM_ENTRIES-1:0]                  chosen_r;
  logic     [NUM_ENTRIES-1:0]                  started_r;
  vba_t     [NUM_ENTRIES-1:0]                  vba_r;
  row_t     [NUM_ENTRIES-1:0]                  row_r;
  wb_slot_t [NUM_ENTRIES-1:0]                  base_r;
  req_id_t  [NUM_ENTRIES-1:0]                  src_r;
  burst_t   [NUM_ENTRIES-1:0]                  burst_r;
  probe_t   [NUM_ENTRIES-1:0]                  probe_r;
  wait_t    [NUM_ENTRIES-1:0]                  wait_r;

  // older_r[e][j]: entry j was admitted before entry e
  logic     [NUM_ENTRIES-1:0][NUM_ENTRIES-1:0] older_r;

  // rank_r[e][j]: entry e is chosen ahead of entry j
  logic     [NUM_ENTRIES-1:0][NUM_ENTRIES-1:0] rank_r;
  logic     [NUM_ENTRIES-1:0][NUM_ENTRIES-1:0] rank_nxt;
  key_t     [NUM_ENTRIES-1:0]                  key;

  logic     [   NUM_REQS-1:0][   WEIGHT_W-1:0] weight_r;
  wait_t                                       row_age_r;

  // Sequences left to each requester in the current round
  credit_t  [   NUM_REQS-1:0]                  credit_r;
  credit_t  [   NUM_REQS-1:0]                  credit_nxt;
  logic     [   NUM_REQS-1:0]                  pick_src;
  logic                                        round_end;

  // Entry classes
  logic     [NUM_ENTRIES-1:0]                  client_rd;
  logic     [NUM_ENTRIES-1:0]                  port_first;
  logic     [NUM_ENTRIES-1:0]                  can_reserve;
  logic     [NUM_ENTRIES-1:0]                  promoted;
  logic     [NUM_ENTRIES-1:0]                  promo_path;
  logic     [NUM_ENTRIES-1:0][NUM_ENTRIES-1:0] bound;
  logic     [NUM_ENTRIES-1:0]                  adm_bound;
  logic     [NUM_ENTRIES-1:0]                  block_wait;
  logic     [   NUM_VBAS-1:0]                  vba_chosen;

  // Token
  logic     [NUM_ENTRIES-1:0]                  token_r;
  logic     [NUM_ENTRIES-1:0]                  token_nxt;
  logic     [NUM_ENTRIES-1:0]                  aged;
  logic     [NUM_ENTRIES-1:0]                  token_take;
  logic     [NUM_ENTRIES-1:0]                  token_path;
  logic                                        token_keep;

  // Choice
  logic     [NUM_ENTRIES-1:0]                  cand;
  logic     [NUM_ENTRIES-1:0]                  first_cand;
  logic     [NUM_ENTRIES-1:0]                  in_credit;

  logic                                        adm_row;
  logic     [NUM_ENTRIES-1:0]                  free_rd;
  logic     [NUM_ENTRIES-1:0]                  free_wr;
  logic     [NUM_ENTRIES-1:0]                  alloc;

  // Ports with an unchosen row read
  logic     [  NUM_PORTS-1:0]                  rd_wait_r;
  logic     [  NUM_PORTS-1:0]                  rd_wait_nxt;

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
  // Entry classes
  // ===========================================================================
  // A client row read reserves its return space when it starts, at the
  // grant of its ACT A, in its port's order. Only its port's oldest
  // unstarted read may be chosen, and only while the port can reserve, so a
  // chosen read that has not started keeps the port's younger rows out and
  // a returned one needs the port's space again. Once started it keeps its
  // space.
  // bound[e][j]: entry j is a row write of e's 4 KB block that e must
  // follow. A row write follows the older row writes of its block, and a row
  // read every row write of its block, because another port's write goes
  // ahead of an unchosen row read and a port's own write waits at admission.
  // A row write on the admission port binds a row read too, so that a read
  // chosen in the cycle of its admission does not pass it.
  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      client_rd[e] = (e < ROW_ENTRIES) && (src_r[e] != req_id_t'(MAINT_REQ));
    end
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      logic older_rd;
      older_rd = 1'b0;
      for (int j = 0; j < NUM_ENTRIES; j++) begin
        older_rd = older_rd || (valid_r[j] && client_rd[j] && !started_r[j] && older_r[e][j]
                                && (src_r[j] == src_r[e]));
        bound[e][j] = valid_r[j] && (j != e) && (j >= ROW_ENTRIES) && (vba_r[j] == vba_r[e])
                   && (row_r[j] == row_r[e]) && ((e < ROW_ENTRIES) || older_r[e][j]);
      end
      adm_bound[e] = adm_row && i_adm.req.write && (e < ROW_ENTRIES)
                  && (bank_vba(i_adm.req.bank) == vba_r[e]) && (i_adm.req.row_addr == row_r[e]);
      port_first[e] = client_rd[e] && !started_r[e] && !older_rd;
      can_reserve[e] = !client_rd[e] || started_r[e]
                    || (port_first[e] && i_rsv_ok[src_r[e][REQ_W-2:0]]);
      promoted[e] = valid_r[e] && client_rd[e] && !started_r[e] && !chosen_r[e]
                 && i_promote[src_r[e][REQ_W-2:0]];
      block_wait[e] = (|bound[e]) || adm_bound[e];
    end
  end

  always_comb begin
    vba_chosen = '0;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      if (valid_r[e] && chosen_r[e]) begin
        vba_chosen[vba_r[e]] = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Aged-row token
  // ===========================================================================
  // An entry's wait counts only while its port can reserve for it. A free
  // token goes to the oldest entry that has waited ROW_AGE cycles, and the
  // holder keeps it until it is chosen or, for a row read, until its port
  // can no longer reserve for it. While a column head waits on the VBA of
  // the oldest aged entry, the token stays free. Training drops the token
  // and keeps it free, while the waits go on counting, so the oldest aged
  // entry takes it again only after training by the same rule.
  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      aged[e] = valid_r[e] && !fresh_r[e] && !chosen_r[e] && can_reserve[e]
             && (wait_r[e] >= row_age_r);
    end
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      token_take[e] = aged[e] && !(|(aged & older_r[e])) && !i_col_held[vba_r[e]];
    end
    token_keep = |(token_r & valid_r & ~chosen_r & can_reserve & ~o_pick);
    token_nxt  = token_keep ? token_r : token_take & ~o_pick;
    if (i_train_busy) begin
      token_nxt = '0;
    end
  end

  // The holder and the rows of its block that it must follow go first. Only
  // they may be chosen while column heads wait on the row path's ownership
  // of the VBA. The rows that a promoted read must follow go with it.
  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      logic follow;
      logic promo_follow;
      follow       = 1'b0;
      promo_follow = 1'b0;
      for (int j = 0; j < NUM_ENTRIES; j++) begin
        follow       = follow || (token_r[j] && bound[j][e]);
        promo_follow = promo_follow || (promoted[j] && bound[j][e]);
      end
      token_path[e] = token_r[e] || follow;
      promo_path[e] = promoted[e] || promo_follow;
    end
  end

  // ===========================================================================
  // Order
  // ===========================================================================
  // The rank compares promoted, round credit and weight as one key and then
  // age. Promoted rows and the rows they must follow rank among themselves
  // by age alone, so their credit and weight are cleared. Each part is a function of one entry alone and age is a strict
  // order, so the rank is a strict total order. It is registered one cycle
  // ahead of its use, so an entry becomes a candidate from the second cycle
  // after its admission. The token path is applied unregistered in front.
  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      in_credit[e]     = (credit_r[src_r[e]] != '0);
      key[e].promoted  = promo_path[e];
      key[e].in_credit = in_credit[e] && !promo_path[e];
      key[e].weight    = promo_path[e] ? '0 : weight_r[src_r[e]];
    end
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      for (int j = 0; j < NUM_ENTRIES; j++) begin
        rank_nxt[e][j] = (key[e] > key[j]) || ((key[e] == key[j]) && older_r[j][e]);
      end
    end
  end

  // ===========================================================================
  // Choice
  // ===========================================================================
  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      cand[e] = valid_r[e] && !fresh_r[e] && !chosen_r[e] && can_reserve[e] && !block_wait[e]
             && i_vba_ready[vba_r[e]] && !vba_chosen[vba_r[e]] && !i_col_busy[vba_r[e]]
             && (!i_col_held[vba_r[e]] || token_path[e]);
    end
    first_cand = (|(cand & token_path)) ? (cand & token_path) : cand;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      logic beaten;
      beaten = 1'b0;
      for (int j = 0; j < NUM_ENTRIES; j++) begin
        beaten = beaten || (first_cand[j] && rank_r[j][e]);
      end
      o_pick[e] = i_choose && first_cand[e] && !beaten;
    end
  end

  assign o_pick_valid = |o_pick;
  assign o_pick_first = |(o_pick & client_rd & ~started_r);

  // ===========================================================================
  // Round credit
  // ===========================================================================
  // A round gives every requester as many sequences as its weight. It ends
  // with a pick while no candidate has credit left, and each requester then
  // gains its weight again, keeping at most one round unused so that a port
  // that briefly had no row queued can catch up. A lowered weight clamps the
  // credit at once. The clamp takes the weight from the input, which
  // weight_r holds from the next cycle, so the stored credit never lies above
  // two rounds of the weight that it is used with. A requester without
  // credit is picked free and the round goes on, because the credit cannot
  // go below zero.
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
      limit = {i_weight[r], 1'b0};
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
  // Waiting row reads
  // ===========================================================================
  always_comb begin
    rd_wait_nxt = '0;
    for (int e = 0; e < ROW_ENTRIES; e++) begin
      if (valid_r[e] && !chosen_r[e] && client_rd[e]) begin
        rd_wait_nxt[src_r[e][REQ_W-2:0]] = 1'b1;
      end
    end
  end

  // ===========================================================================
  // State
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_wait_r <= '0;
      valid_r   <= '0;
      fresh_r   <= '0;
      chosen_r  <= '0;
      started_r <= '0;
      wait_r    <= '0;
      token_r   <= '0;
      older_r   <= '0;
      rank_r    <= '0;
      weight_r  <= '0;
      row_age_r <= '0;
      credit_r  <= '0;
    end else begin
      rd_wait_r <= rd_wait_nxt;
      weight_r  <= i_weight;
      row_age_r <= i_row_age;
      rank_r    <= rank_nxt;
      credit_r  <= credit_nxt;
      token_r   <= token_nxt;
      fresh_r   <= alloc;
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        if (alloc[e]) begin
          valid_r[e]   <= 1'b1;
          chosen_r[e]  <= 1'b0;
          started_r[e] <= 1'b0;
          wait_r[e]    <= '0;
          older_r[e]   <= valid_r & ~(i_retire_valid ? i_retire : '0);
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
          if (i_start_valid && i_start[e]) begin
            started_r[e] <= 1'b1;
          end
          if (valid_r[e] && !chosen_r[e] && can_reserve[e] && (wait_r[e] != '1)) begin
            wait_r[e] <= wait_r[e] + 1'b1;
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
        burst_r[e] <= i_adm.req.burst;
        probe_r[e] <= i_adm.req.probe;
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  always_comb begin
    o_pending   = '0;
    o_token_vba = '0;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      if (valid_r[e]) begin
        o_pending[vba_r[e]] = 1'b1;
      end
      if (token_r[e]) begin
        o_token_vba = o_token_vba | vba_r[e];
      end
    end
  end

  assign o_token_valid = |token_r;
  assign o_credit      = credit_r;
  assign o_rd_wait     = rd_wait_r;
  assign o_valid       = valid_r;
  assign o_vba         = vba_r;
  assign o_row         = row_r;
  assign o_base        = base_r;
  assign o_src         = src_r;
  assign o_burst       = burst_r;
  assign o_probe       = probe_r;

  // Fields of a row request that the sequence does not use
  logic unused_adm;
  assign unused_adm = ^{i_adm.req.col, i_adm.req.word_en, i_adm.req.word_partial};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // No overflow
  a_adm_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) adm_row |-> $onehot(alloc));

  a_pick_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_pick));

  // A candidate is always chosen when the generator asks for one
  a_pick_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_choose && (|cand)) |-> o_pick_valid);

  // The pick is a candidate that no other candidate ranks ahead of
  function automatic logic pick_first();
    logic ok;
    ok = ((o_pick & cand) == o_pick);
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      for (int j = 0; j < NUM_ENTRIES; j++) begin
        if (o_pick[e] && first_cand[j] && (j != e)) begin
          ok = ok && rank_r[e][j];
        end
      end
    end
    return ok;
  endfunction

  a_pick_cand :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick_first());

  // The token holder goes first whenever it can start
  a_token_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_choose && (|(cand & token_r))) |-> (o_pick == (cand & token_r)));

  a_retire_chosen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_retire_valid |-> ($onehot(
      i_retire
  ) && ((i_retire & valid_r & chosen_r) == i_retire)));
  a_drop_chosen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_drop_valid |-> ($onehot(
      i_drop
  ) && ((i_drop & valid_r & chosen_r) == i_drop)));

  // Chosen entries hold different VBAs, and none passes an older one of its
  // block that involves a row write
  for (genvar e = 0; e < NUM_ENTRIES; e++) begin : g_chosen
    for (genvar j = 0; j < NUM_ENTRIES; j++) begin : g_pair
      if (e != j) begin : g_other
        a_one_chosen_per_vba :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
          (valid_r[e] && valid_r[j] && chosen_r[e] && chosen_r[j]) |-> (vba_r[e] != vba_r[j]));
        a_block_order :
        assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pick[e] |-> !bound[e][j]);
      end
    end
  end

  // A client row read is first chosen only as its port's oldest unstarted
  // read, while its port can reserve
  a_pick_reserve :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pick_first |-> |(o_pick & port_first & can_reserve));

  // One token, held by a waiting entry that can reserve
  a_token_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(token_r));
  a_token_holder :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((token_r & ~(valid_r & ~chosen_r)) == '0));

  // No token from the cycle after training starts until it ends
  a_token_train :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_train_busy |=> (token_r == '0));

  // The rank is a strict total order over the entries that can be chosen
  function automatic logic rank_total();
    logic ok;
    ok = 1'b1;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      for (int j = 0; j < NUM_ENTRIES; j++) begin
        if ((e != j) && valid_r[e] && valid_r[j] && !fresh_r[e] && !fresh_r[j]) begin
          ok = ok && (rank_r[e][j] != rank_r[j][e]);
          for (int k = 0; k < NUM_ENTRIES; k++) begin
            if (valid_r[k] && !fresh_r[k] && rank_r[e][j] && rank_r[j][k]) begin
              ok = ok && rank_r[e][k];
            end
          end
        end
      end
    end
    return ok;
  endfunction

  a_rank_total :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rank_total());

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
