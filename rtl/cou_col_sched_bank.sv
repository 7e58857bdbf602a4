// =============================================================================
// cou_col_sched_bank.sv : bank state and stage 1 candidates
// =============================================================================

module cou_col_sched_bank
  import cou_pkg::*;
(
    input logic                i_clk,
    input logic                i_rst_n,
    input logic [HITCAP_W-1:0] i_hit_cap,

    // Bank state from the tracker and banks wanted elsewhere
    input logic [NUM_BANKS-1:0] i_bank_open,
    input logic [NUM_BANKS-1:0] i_bank_need,
    input logic [NUM_BANKS-1:0] i_bank_block,

    // Current direction
    input logic i_dir_write,

    // Grants of the offers
    input logic  i_col_granted,
    input bank_t i_col_bank,
    input logic  i_col_write,
    input logic  i_row_granted,
    input bank_t i_row_bank,

    // Read entries
    input bank_t [RD_ENTRIES-1:0] i_rd_bank,
    input logic  [RD_ENTRIES-1:0] i_rd_hit,
    input logic  [RD_ENTRIES-1:0] i_rd_elig,
    input logic  [RD_ENTRIES-1:0] i_rd_live_hit,
    input logic  [RD_ENTRIES-1:0] i_rd_first_hit,
    input logic  [RD_ENTRIES-1:0] i_rd_first,
    input logic  [RD_ENTRIES-1:0] i_rd_urgent,
    input logic  [RD_ENTRIES-1:0] i_rd_aged,

    // Write entries
    input bank_t [WR_ENTRIES-1:0] i_wr_bank,
    input logic  [WR_ENTRIES-1:0] i_wr_hit,
    input logic  [WR_ENTRIES-1:0] i_wr_elig,
    input logic  [WR_ENTRIES-1:0] i_wr_live_hit,
    input logic  [WR_ENTRIES-1:0] i_wr_first_hit,
    input logic  [WR_ENTRIES-1:0] i_wr_first,
    input logic  [WR_ENTRIES-1:0] i_wr_urgent,
    input logic  [WR_ENTRIES-1:0] i_wr_aged,

    // Bank membership and state
    output logic [NUM_BANKS-1:0][RD_ENTRIES-1:0] o_rd_in_bank,
    output logic [NUM_BANKS-1:0][WR_ENTRIES-1:0] o_wr_in_bank,
    output logic [NUM_BANKS-1:0]                 o_need,
    output logic [NUM_BANKS-1:0]                 o_block,
    output logic [NUM_BANKS-1:0]                 o_settled,

    // Registered stage 1 results
    output logic [RD_ENTRIES-1:0] o_rd_pick,
    output logic [WR_ENTRIES-1:0] o_wr_pick,
    output logic [RD_ENTRIES-1:0] o_act_rd,
    output logic [WR_ENTRIES-1:0] o_act_wr,
    output logic [ NUM_BANKS-1:0] o_row_req,
    output logic [ NUM_BANKS-1:0] o_row_act,
    output logic [ NUM_BANKS-1:0] o_row_need,
    output logic [ NUM_BANKS-1:0] o_ahead,
    output logic                  o_rd_issuable,
    output logic                  o_wr_issuable,
    output logic                  o_rd_urgent,
    output logic                  o_wr_urgent
);

  // A bank is left alone for SETTLE_CYCLES after its ACT or PRE is granted,
  // until the tracker's bank state and the registered hit flags catch up.
  // tRCDRD and tRP are longer, so no command is delayed by it.
  localparam int SETTLE_CYCLES = 4;
  localparam int SETTLE_W = 3;

  // Bank state
  logic [ NUM_BANKS-1:0]                 open_r;
  logic [ NUM_BANKS-1:0]                 need_r;
  logic [ NUM_BANKS-1:0]                 block_r;
  logic [ NUM_BANKS-1:0][  SETTLE_W-1:0] settle_r;
  logic [ NUM_BANKS-1:0][  HITCAP_W-1:0] hit_count_r;
  logic [ NUM_BANKS-1:0]                 miss_wait_r;
  logic [ NUM_BANKS-1:0]                 turn_wr_r;
  logic [ NUM_BANKS-1:0]                 capped;
  logic [ NUM_BANKS-1:0]                 blocked;
  logic [ NUM_BANKS-1:0]                 settled;

  // Per-bank summaries
  logic [ NUM_BANKS-1:0][RD_ENTRIES-1:0] rd_in_bank;
  logic [ NUM_BANKS-1:0][WR_ENTRIES-1:0] wr_in_bank;
  logic [ NUM_BANKS-1:0]                 rd_elig_bank;
  logic [ NUM_BANKS-1:0]                 wr_elig_bank;
  logic [ NUM_BANKS-1:0]                 live_hit_bank;
  logic [ NUM_BANKS-1:0]                 rd_miss_bank;
  logic [ NUM_BANKS-1:0]                 wr_miss_bank;
  logic [ NUM_BANKS-1:0]                 rd_urgent_bank;
  logic [ NUM_BANKS-1:0]                 wr_urgent_bank;
  logic [ NUM_BANKS-1:0]                 rd_pick_bank;
  logic [ NUM_BANKS-1:0]                 wr_pick_bank;
  logic [ NUM_BANKS-1:0]                 miss_bank;
  logic [ NUM_BANKS-1:0]                 old_bank;
  logic [  NUM_VBAS-1:0]                 miss_vba;
  logic                                  lead_valid_nxt;
  vba_t                                  lead_vba_nxt;
  logic [ NUM_BANKS-1:0]                 ahead_nxt;

  // Stage 1
  logic [ NUM_BANKS-1:0]                 rd_claim;
  logic [ NUM_BANKS-1:0]                 wr_claim;
  logic [ NUM_BANKS-1:0]                 use_rd;
  logic [ NUM_BANKS-1:0]                 row_req_nxt;
  logic [ NUM_BANKS-1:0]                 row_act_nxt;
  logic [ NUM_BANKS-1:0]                 row_need_nxt;
  logic [ NUM_BANKS-1:0]                 miss_wait_nxt;
  logic [RD_ENTRIES-1:0]                 rd_pick_nxt;
  logic [WR_ENTRIES-1:0]                 wr_pick_nxt;
  logic [RD_ENTRIES-1:0]                 act_rd_nxt;
  logic [WR_ENTRIES-1:0]                 act_wr_nxt;
  logic                                  rd_issuable_nxt;
  logic                                  wr_issuable_nxt;
  logic                                  rd_urgent_nxt;
  logic                                  wr_urgent_nxt;

  logic [RD_ENTRIES-1:0]                 rd_pick_r;
  logic [WR_ENTRIES-1:0]                 wr_pick_r;
  logic [RD_ENTRIES-1:0]                 act_rd_r;
  logic [WR_ENTRIES-1:0]                 act_wr_r;
  logic [ NUM_BANKS-1:0]                 row_req_r;
  logic [ NUM_BANKS-1:0]                 row_act_r;
  logic [ NUM_BANKS-1:0]                 row_need_r;
  logic                                  lead_valid_r;
  vba_t                                  lead_vba_r;
  logic [ NUM_BANKS-1:0]                 ahead_r;
  logic                                  rd_issuable_r;
  logic                                  wr_issuable_r;
  logic                                  rd_urgent_r;
  logic                                  wr_urgent_r;

  // ---------------------------------------------------------------------------
  // Bank state
  // ---------------------------------------------------------------------------
  // Registered with the queues' hit flags, so stage 1 sees one snapshot
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r  <= '0;
      need_r  <= '0;
      block_r <= '0;
    end else begin
      open_r  <= i_bank_open;
      need_r  <= i_bank_need;
      block_r <= i_bank_block;
    end
  end

  // Settle window, hit run and turn per bank
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settle_r    <= '0;
      hit_count_r <= '0;
      turn_wr_r   <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (i_col_granted && (i_col_bank == bank_t'(b)) && (i_col_write == turn_wr_r[b])) begin
          turn_wr_r[b] <= !turn_wr_r[b];
        end
        if (i_row_granted && (i_row_bank == bank_t'(b))) begin
          settle_r[b]    <= SETTLE_W'(SETTLE_CYCLES);
          hit_count_r[b] <= '0;
        end else begin
          if (settle_r[b] != '0) begin
            settle_r[b] <= settle_r[b] - SETTLE_W'(1);
          end
          if (i_col_granted && (i_col_bank == bank_t'(b)) && miss_wait_r[b]
              && (hit_count_r[b] != '1)) begin
            hit_count_r[b] <= hit_count_r[b] + HITCAP_W'(1);
          end
        end
      end
    end
  end

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      settled[b] = (settle_r[b] == '0);
      capped[b]  = miss_wait_r[b] && (hit_count_r[b] >= i_hit_cap);
      blocked[b] = block_r[b] || capped[b];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: one candidate per bank and direction
  // ---------------------------------------------------------------------------
  // Per-bank summaries, as reductions over bank membership
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int e = 0; e < RD_ENTRIES; e++) begin
        rd_in_bank[b][e] = (i_rd_bank[e] == bank_t'(b));
      end
      for (int j = 0; j < WR_ENTRIES; j++) begin
        wr_in_bank[b][j] = (i_wr_bank[j] == bank_t'(b));
      end
      rd_elig_bank[b]  = |(i_rd_elig & rd_in_bank[b]);
      wr_elig_bank[b]  = |(i_wr_elig & wr_in_bank[b]);
      live_hit_bank[b] = |(i_rd_live_hit & rd_in_bank[b]) || |(i_wr_live_hit & wr_in_bank[b]);
      rd_miss_bank[b]  = |(i_rd_first & ~i_rd_hit & rd_in_bank[b]);
      wr_miss_bank[b]  = |(i_wr_first & ~i_wr_hit & wr_in_bank[b]);
    end
  end

  // Row command per bank. A blocked or capped bank is precharged whatever
  // hits it holds. Otherwise an open bank is closed only when no live hit
  // remains and a miss waits or the bank is needed elsewhere, and a closed
  // bank is opened for the oldest entry of the direction it serves. A need
  // does not hold queued work off a closed bank, because the refresh engine
  // waits for that work to drain and the two would wait on each other until
  // the postponement cap. For the same reason a need does not cap the hit
  // run: the row would only be opened again for the hits left behind.
  //
  // A direction claims a bank when it has an eligible entry there and is
  // the current direction or urgent in that bank. The bank serves the one
  // claimant, and when both claim it serves them in turn, passing on at
  // each column command of the served direction. The hit run is capped
  // only for a miss of the served direction, so the ACT after the cap
  // opens the row of that miss and the turn stays until it is served.
  // Capping for the other direction as well would let a cap of zero close
  // and reopen the same row for ever.
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      rd_claim[b] = rd_elig_bank[b] && (!i_dir_write || rd_urgent_bank[b]);
      wr_claim[b] = wr_elig_bank[b] && (i_dir_write || wr_urgent_bank[b]);
      if (rd_claim[b] && wr_claim[b]) begin
        use_rd[b] = !turn_wr_r[b];
      end else if (rd_claim[b] || wr_claim[b]) begin
        use_rd[b] = rd_claim[b];
      end else begin
        use_rd[b] = rd_elig_bank[b] && (!i_dir_write || !wr_elig_bank[b]);
      end
      miss_wait_nxt[b] = open_r[b] && (use_rd[b] ? (rd_miss_bank[b] && rd_claim[b])
                                               : (wr_miss_bank[b] && wr_claim[b]));
      row_need_nxt[b] = (need_r[b] || block_r[b]) && open_r[b];
      if (blocked[b]) begin
        row_req_nxt[b] = open_r[b];
        row_act_nxt[b] = 1'b0;
      end else if (open_r[b]) begin
        row_req_nxt[b] = !live_hit_bank[b] && (rd_elig_bank[b] || wr_elig_bank[b] || need_r[b]);
        row_act_nxt[b] = 1'b0;
      end else begin
        row_req_nxt[b] = rd_elig_bank[b] || wr_elig_bank[b];
        row_act_nxt[b] = 1'b1;
      end
    end
  end

  // Column picks and activate targets
  always_comb begin
    for (int e = 0; e < RD_ENTRIES; e++) begin
      rd_pick_nxt[e] = i_rd_first_hit[e] && !blocked[i_rd_bank[e]];
      act_rd_nxt[e]  = i_rd_first[e] && row_req_nxt[i_rd_bank[e]] && row_act_nxt[i_rd_bank[e]]
                     && use_rd[i_rd_bank[e]];
    end
    for (int j = 0; j < WR_ENTRIES; j++) begin
      wr_pick_nxt[j] = i_wr_first_hit[j] && !blocked[i_wr_bank[j]];
      act_wr_nxt[j]  = i_wr_first[j] && row_req_nxt[i_wr_bank[j]] && row_act_nxt[i_wr_bank[j]]
                     && !use_rd[i_wr_bank[j]];
    end
  end

  // A direction is issuable when it has a hit to serve or a bank whose row
  // command serves it. The mode falls back on this to avoid a deadlock.
  assign rd_issuable_nxt = (|rd_pick_nxt) || (|(rd_elig_bank & row_req_nxt));
  assign wr_issuable_nxt = (|wr_pick_nxt) || (|(wr_elig_bank & row_req_nxt));

  // Urgency counts only in banks that the urgent direction can serve now.
  // An aged entry behind a bank held open for the other direction would
  // otherwise pin its direction while unrelated entries issue.
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      rd_urgent_bank[b] = |(i_rd_urgent & i_rd_elig & rd_in_bank[b]);
      wr_urgent_bank[b] = |(i_wr_urgent & i_wr_elig & wr_in_bank[b]);
      rd_pick_bank[b]   = |(rd_pick_nxt & rd_in_bank[b]);
      wr_pick_bank[b]   = |(wr_pick_nxt & wr_in_bank[b]);
    end
  end

  assign rd_urgent_nxt = |(rd_urgent_bank & (rd_pick_bank | row_req_nxt));
  assign wr_urgent_nxt = |(wr_urgent_bank & (wr_pick_bank | row_req_nxt));

  // Banks served first by stage 2
  //
  // Streams admitted in turn reach their row ends together, and every bank
  // then precharges and opens at once while no bank has a hit to fill the
  // data bus. One VBA with a queued miss therefore holds the lead, and its
  // banks go first until its misses have opened their rows. The lead VBA
  // finishes its rows early, so its precharge and activate overlap the
  // hits of the other VBAs, and the lead then passes to the next VBA with a
  // queued miss. A bank with an urgent entry, or one that has waited
  // PASS_AGE cycles, goes first as well, so the lead never passes such an
  // entry.
  always_comb begin
    miss_vba = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      miss_bank[b] = |(i_rd_elig & ~i_rd_hit & rd_in_bank[b])
                  || |(i_wr_elig & ~i_wr_hit & wr_in_bank[b]);
      old_bank[b]  = |(i_rd_elig & (i_rd_aged | i_rd_urgent) & rd_in_bank[b])
                  || |(i_wr_elig & (i_wr_aged | i_wr_urgent) & wr_in_bank[b]);
      miss_vba[bank_vba(bank_t'(b))] = miss_vba[bank_vba(bank_t'(b))] | miss_bank[b];
    end
  end

  // Lowest VBA with a miss takes a free lead
  always_comb begin
    lead_valid_nxt = lead_valid_r && miss_vba[lead_vba_r];
    lead_vba_nxt   = lead_vba_r;
    if (!lead_valid_nxt) begin
      for (int v = NUM_VBAS - 1; v >= 0; v--) begin
        if (miss_vba[v]) begin
          lead_valid_nxt = 1'b1;
          lead_vba_nxt   = vba_t'(v);
        end
      end
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      ahead_nxt[b] = (lead_valid_nxt && (bank_vba(bank_t'(b)) == lead_vba_nxt)) || old_bank[b];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_pick_r     <= '0;
      wr_pick_r     <= '0;
      act_rd_r      <= '0;
      act_wr_r      <= '0;
      row_req_r     <= '0;
      row_act_r     <= '0;
      row_need_r    <= '0;
      lead_valid_r  <= 1'b0;
      lead_vba_r    <= '0;
      ahead_r       <= '0;
      miss_wait_r   <= '0;
      rd_issuable_r <= 1'b0;
      wr_issuable_r <= 1'b0;
      rd_urgent_r   <= 1'b0;
      wr_urgent_r   <= 1'b0;
    end else begin
      rd_pick_r     <= rd_pick_nxt;
      wr_pick_r     <= wr_pick_nxt;
      act_rd_r      <= act_rd_nxt;
      act_wr_r      <= act_wr_nxt;
      row_req_r     <= row_req_nxt;
      row_act_r     <= row_act_nxt;
      row_need_r    <= row_need_nxt;
      lead_valid_r  <= lead_valid_nxt;
      lead_vba_r    <= lead_vba_nxt;
      ahead_r       <= ahead_nxt;
      miss_wait_r   <= miss_wait_nxt;
      rd_issuable_r <= rd_issuable_nxt;
      wr_issuable_r <= wr_issuable_nxt;
      rd_urgent_r   <= rd_urgent_nxt;
      wr_urgent_r   <= wr_urgent_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign o_rd_in_bank  = rd_in_bank;
  assign o_wr_in_bank  = wr_in_bank;
  assign o_need        = need_r;
  assign o_block       = block_r;
  assign o_settled     = settled;
  assign o_rd_pick     = rd_pick_r;
  assign o_wr_pick     = wr_pick_r;
  assign o_act_rd      = act_rd_r;
  assign o_act_wr      = act_wr_r;
  assign o_row_req     = row_req_r;
  assign o_row_act     = row_act_r;
  assign o_row_need    = row_need_r;
  assign o_ahead       = ahead_r;
  assign o_rd_issuable = rd_issuable_r;
  assign o_wr_issuable = wr_issuable_r;
  assign o_rd_urgent   = rd_urgent_r;
  assign o_wr_urgent   = wr_urgent_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_check
    a_rd_pick_one :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(rd_pick_r & rd_in_bank[b]));
    a_wr_pick_one :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(wr_pick_r & wr_in_bank[b]));
    a_settle_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (settle_r[b] <= SETTLE_W'(SETTLE_CYCLES)));
  end

  // The lead stays with its VBA while that VBA has a queued miss, and is
  // free when no VBA has one
  a_lead_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (lead_valid_r && miss_vba[lead_vba_r]) |=> (lead_valid_r && (lead_vba_r == $past(
      lead_vba_r
  ))));
  a_lead_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (miss_vba == '0) |=> !lead_valid_r);
`endif

endmodule
