// =============================================================================
// cou_timing_bank.sv : per-bank interval counters of the timing tracker
// =============================================================================

module cou_timing_bank
  import cou_pkg::*;
  import cou_timing_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Loads of the previous cycle's commands, one cycle short, and in full as
    // they stood at the grant
    input row_load_t i_row_load,
    input col_load_t i_col_load,
    input row_load_t i_row_early,
    input col_load_t i_col_early,

    // Slacks those loads exceed, picked at the grant
    input row_over_t   i_row_over,
    input slack_done_t i_col_pre_over,
    input slack_done_t i_implied_over,

    // Previous cycle's commands
    input logic                  i_row_valid,
    input cmd_e                  i_row_kind,
    input bank_t                 i_row_bank,
    input logic                  i_col_read,
    input logic  [NUM_BANKS-1:0] i_act_hit,
    input logic  [NUM_BANKS-1:0] i_pre_hit,
    input logic  [NUM_BANKS-1:0] i_ref_hit,
    input logic  [NUM_BANKS-1:0] i_rd_hit,
    input logic  [NUM_BANKS-1:0] i_wr_hit,

    // Commands granted this cycle, with the slacks their loads exceed
    input row_over_t                   i_row_over_next,
    input slack_done_t                 i_col_pre_over_next,
    input slack_done_t                 i_implied_over_next,
    input logic                        i_row_valid_next,
    input cmd_e                        i_row_kind_next,
    input bank_t                       i_row_bank_next,
    input logic        [NUM_BANKS-1:0] i_act_hit_next,
    input logic        [NUM_BANKS-1:0] i_pre_hit_next,
    input logic        [NUM_BANKS-1:0] i_ref_hit_next,
    input logic        [NUM_BANKS-1:0] i_rd_hit_next,
    input logic        [NUM_BANKS-1:0] i_wr_hit_next,

    // Counter at most each slack, the previous cycle's command counted
    output slack_done_t [NUM_BANKS-1:0] o_act_done,
    output slack_done_t [NUM_BANKS-1:0] o_pre_done,
    output slack_done_t [NUM_BANKS-1:0] o_implied_done,
    output slack_done_t [NUM_BANKS-1:0] o_rd_done,
    output slack_done_t [NUM_BANKS-1:0] o_wr_done,
    output slack_done_t [NUM_BANKS-1:0] o_rrd_done,
    output slack_done_t [NUM_BANKS-1:0] o_ref_done,

    // The same flags as they will stand next cycle
    output slack_done_t [NUM_BANKS-1:0] o_act_done_next,
    output slack_done_t [NUM_BANKS-1:0] o_pre_done_next,
    output slack_done_t [NUM_BANKS-1:0] o_implied_done_next,
    output slack_done_t [NUM_BANKS-1:0] o_rd_done_next,
    output slack_done_t [NUM_BANKS-1:0] o_wr_done_next,
    output slack_done_t [NUM_BANKS-1:0] o_rrd_done_next,
    output slack_done_t [NUM_BANKS-1:0] o_ref_done_next,

    // Refresh of the bank ends this cycle
    output logic [NUM_BANKS-1:0] o_ref_end
);

  // ===========================================================================
  // Signals
  // ===========================================================================
  wait_t       [NUM_BANKS-1:0] act_wait_r;
  wait_t       [NUM_BANKS-1:0] act_wait_nxt;
  wait_t       [NUM_BANKS-1:0] pre_wait_r;
  wait_t       [NUM_BANKS-1:0] pre_wait_nxt;
  wait_t       [NUM_BANKS-1:0] implied_wait_r;
  wait_t       [NUM_BANKS-1:0] implied_wait_nxt;
  short_wait_t [NUM_BANKS-1:0] rd_wait_r;
  short_wait_t [NUM_BANKS-1:0] rd_wait_nxt;
  short_wait_t [NUM_BANKS-1:0] wr_wait_r;
  short_wait_t [NUM_BANKS-1:0] wr_wait_nxt;
  short_wait_t [NUM_BANKS-1:0] rrd_wait_r;
  short_wait_t [NUM_BANKS-1:0] rrd_wait_nxt;
  tck_t        [NUM_BANKS-1:0] ref_wait_r;
  tck_t        [NUM_BANKS-1:0] ref_wait_nxt;

  // Counter at most each slack
  slack_done_t [NUM_BANKS-1:0] act_done_r;
  slack_done_t [NUM_BANKS-1:0] act_done_nxt;
  slack_done_t [NUM_BANKS-1:0] pre_done_r;
  slack_done_t [NUM_BANKS-1:0] pre_done_nxt;
  slack_done_t [NUM_BANKS-1:0] implied_done_r;
  slack_done_t [NUM_BANKS-1:0] implied_done_nxt;
  slack_done_t [NUM_BANKS-1:0] rd_done_r;
  slack_done_t [NUM_BANKS-1:0] rd_done_nxt;
  slack_done_t [NUM_BANKS-1:0] wr_done_r;
  slack_done_t [NUM_BANKS-1:0] wr_done_nxt;
  slack_done_t [NUM_BANKS-1:0] rrd_done_r;
  slack_done_t [NUM_BANKS-1:0] rrd_done_nxt;
  slack_done_t [NUM_BANKS-1:0] ref_done_r;
  slack_done_t [NUM_BANKS-1:0] ref_done_nxt;

  // Events and loads
  logic                        prea_hit;
  logic        [NUM_BANKS-1:0] rrd_hit;
  logic        [NUM_BANKS-1:0] act_load;
  logic        [NUM_BANKS-1:0] pre_load;
  logic        [NUM_BANKS-1:0] col_hit;
  wait_t                       implied_value;
  wait_t       [NUM_BANKS-1:0] act_value;
  wait_t       [NUM_BANKS-1:0] pre_value;
  short_wait_t [NUM_BANKS-1:0] rrd_value;
  wait_t                       implied_early;
  wait_t       [NUM_BANKS-1:0] act_early;
  wait_t       [NUM_BANKS-1:0] pre_early;
  short_wait_t [NUM_BANKS-1:0] rrd_early;
  slack_done_t [NUM_BANKS-1:0] act_over;
  slack_done_t [NUM_BANKS-1:0] pre_over;
  slack_done_t [NUM_BANKS-1:0] rrd_over;

  // Events of this cycle's command, for the flags of the next cycle
  logic                        prea_hit_next;
  logic        [NUM_BANKS-1:0] rrd_hit_next;
  logic        [NUM_BANKS-1:0] act_load_next;
  logic        [NUM_BANKS-1:0] pre_load_next;
  logic        [NUM_BANKS-1:0] col_hit_next;
  slack_done_t [NUM_BANKS-1:0] act_over_next;
  slack_done_t [NUM_BANKS-1:0] pre_over_next;
  slack_done_t [NUM_BANKS-1:0] rrd_over_next;

  // Each part of the tracker reads only its own fields of the shared tables
  logic                        unused_fields;
  assign unused_fields = ^{i_row_load, i_col_load, i_row_early, i_col_early, i_row_over, i_row_over_next};

  // ===========================================================================
  // Load values
  // ===========================================================================
  // A row-class and a column command never meet on one bank in a cycle, and
  // PREA never shares a cycle with a column command, so each bank takes at
  // most one load per counter.
  assign prea_hit = i_row_valid && (i_row_kind == CMD_PREA);

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      rrd_hit[b] = i_row_valid && (i_row_kind == CMD_ACT) && !i_act_hit[b];
    end
  end

  // Load values per bank, for the counters and for the flags they hold now
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (i_act_hit[b]) begin
        act_value[b] = i_row_load.act_act;
        act_early[b] = i_row_early.act_act;
        act_over[b]  = i_row_over.act_act;
      end else begin
        act_value[b] = i_row_load.pre_act;
        act_early[b] = i_row_early.pre_act;
        act_over[b]  = i_row_over.pre_act;
      end

      if (i_act_hit[b]) begin
        pre_value[b] = wait_t'(i_row_load.act_pre);
        pre_early[b] = wait_t'(i_row_early.act_pre);
        pre_over[b]  = i_row_over.act_pre;
      end else if (i_col_read) begin
        pre_value[b] = i_col_load.rd_pre;
        pre_early[b] = i_col_early.rd_pre;
        pre_over[b]  = i_col_pre_over;
      end else begin
        pre_value[b] = i_col_load.wr_pre;
        pre_early[b] = i_col_early.wr_pre;
        pre_over[b]  = i_col_pre_over;
      end

      if (bank_group(i_row_bank) == bank_group(bank_t'(b))) begin
        rrd_value[b] = i_row_load.rrd_group;
        rrd_early[b] = i_row_early.rrd_group;
        rrd_over[b]  = i_row_over.rrd_group;
      end else begin
        rrd_value[b] = i_row_load.rrd_other;
        rrd_early[b] = i_row_early.rrd_other;
        rrd_over[b]  = i_row_over.rrd_other;
      end
    end
  end

  // ===========================================================================
  // Counters
  // ===========================================================================
  // implied_wait_r runs to tRP after the latest RD or WR precharge condition
  // of the bank, the earliest ACT after an implied precharge (ACT + tRAS +
  // tRP is in act_wait_r already). ACT, REFPB and MRS all wait for it. After
  // a PRE or PREA it runs out no later than act_wait_r, so only a bank closed
  // by RDA or WRA is held by it.
  //
  // Each counter also keeps a registered flag per slack, set when its next
  // value is at most that slack. The legality terms read the flags, which
  // keeps the wide zero compares of the counters off the grant path.
  assign implied_value = i_col_read ? i_col_load.rda_act : i_col_load.wra_act;
  assign implied_early = i_col_read ? i_col_early.rda_act : i_col_early.wra_act;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      act_load[b] = i_act_hit[b] || i_pre_hit[b] || prea_hit;
      pre_load[b] = i_act_hit[b] || i_rd_hit[b] || i_wr_hit[b];
      col_hit[b]  = i_rd_hit[b] || i_wr_hit[b];
    end
  end

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      act_wait_nxt[b] =
          wait_t'(wait_next(tck_t'(act_wait_r[b]), act_load[b], tck_t'(act_value[b])));
      act_done_nxt[b] = done_next(tck_t'(act_wait_r[b]), act_load[b], tck_t'(act_value[b]));
      implied_wait_nxt[b] =
          wait_t'(wait_next(tck_t'(implied_wait_r[b]), col_hit[b], tck_t'(implied_value)));
      implied_done_nxt[b] = done_next(tck_t'(implied_wait_r[b]), col_hit[b], tck_t'(implied_value));
      pre_wait_nxt[b] =
          wait_t'(wait_next(tck_t'(pre_wait_r[b]), pre_load[b], tck_t'(pre_value[b])));
      pre_done_nxt[b] = done_next(tck_t'(pre_wait_r[b]), pre_load[b], tck_t'(pre_value[b]));
      rd_wait_nxt[b] =
          short_wait_t'(wait_next(tck_t'(rd_wait_r[b]), i_act_hit[b], tck_t'(i_row_load.act_rd)));
      rd_done_nxt[b] = done_next(tck_t'(rd_wait_r[b]), i_act_hit[b], tck_t'(i_row_load.act_rd));
      wr_wait_nxt[b] =
          short_wait_t'(wait_next(tck_t'(wr_wait_r[b]), i_act_hit[b], tck_t'(i_row_load.act_wr)));
      wr_done_nxt[b] = done_next(tck_t'(wr_wait_r[b]), i_act_hit[b], tck_t'(i_row_load.act_wr));
      rrd_wait_nxt[b] =
          short_wait_t'(wait_next(tck_t'(rrd_wait_r[b]), rrd_hit[b], tck_t'(rrd_value[b])));
      rrd_done_nxt[b] = done_next(tck_t'(rrd_wait_r[b]), rrd_hit[b], tck_t'(rrd_value[b]));
      ref_wait_nxt[b] = wait_next(ref_wait_r[b], i_ref_hit[b], i_row_load.ref_bank);
      ref_done_nxt[b] = done_next(ref_wait_r[b], i_ref_hit[b], i_row_load.ref_bank);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      act_wait_r     <= '0;
      pre_wait_r     <= '0;
      implied_wait_r <= '0;
      rd_wait_r      <= '0;
      wr_wait_r      <= '0;
      rrd_wait_r     <= '0;
      ref_wait_r     <= '0;
      act_done_r     <= '1;
      pre_done_r     <= '1;
      implied_done_r <= '1;
      rd_done_r      <= '1;
      wr_done_r      <= '1;
      rrd_done_r     <= '1;
      ref_done_r     <= '1;
    end else begin
      act_wait_r     <= act_wait_nxt;
      pre_wait_r     <= pre_wait_nxt;
      implied_wait_r <= implied_wait_nxt;
      rd_wait_r      <= rd_wait_nxt;
      wr_wait_r      <= wr_wait_nxt;
      rrd_wait_r     <= rrd_wait_nxt;
      ref_wait_r     <= ref_wait_nxt;
      act_done_r     <= act_done_nxt;
      pre_done_r     <= pre_done_nxt;
      implied_done_r <= implied_done_nxt;
      rd_done_r      <= rd_done_nxt;
      wr_done_r      <= wr_done_nxt;
      rrd_done_r     <= rrd_done_nxt;
      ref_done_r     <= ref_done_nxt;
    end
  end

  // ===========================================================================
  // Flags with the previous cycle's command counted
  // ===========================================================================
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      o_act_done[b] = act_done_r[b] & ~load_held(act_load[b], act_over[b]);
      o_implied_done[b] = implied_done_r[b] & ~load_held(col_hit[b], i_implied_over);
      o_pre_done[b] = pre_done_r[b] & ~load_held(pre_load[b], pre_over[b]);
      o_rd_done[b] = rd_done_r[b] & ~load_held(i_act_hit[b], i_row_over.act_rd);
      o_wr_done[b] = wr_done_r[b] & ~load_held(i_act_hit[b], i_row_over.act_wr);
      o_rrd_done[b] = rrd_done_r[b] & ~load_held(rrd_hit[b], rrd_over[b]);
      o_ref_done[b] = ref_done_r[b] & ~load_held(i_ref_hit[b], i_row_over.ref_bank);
      o_ref_end[b] = ref_done_nxt[b][0];
    end
  end

  // ===========================================================================
  // Flags of the next cycle with this cycle's command counted
  // ===========================================================================
  // The same terms as above, from the values that the flags and the
  // command registers take at the clock edge. The command arrives late in
  // the cycle, so it only clears flags that were formed without it.
  assign prea_hit_next = i_row_valid_next && (i_row_kind_next == CMD_PREA);

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      rrd_hit_next[b]  = i_row_valid_next && (i_row_kind_next == CMD_ACT) && !i_act_hit_next[b];
      act_load_next[b] = i_act_hit_next[b] || i_pre_hit_next[b] || prea_hit_next;
      pre_load_next[b] = i_act_hit_next[b] || i_rd_hit_next[b] || i_wr_hit_next[b];
      col_hit_next[b]  = i_rd_hit_next[b] || i_wr_hit_next[b];
      act_over_next[b] = i_act_hit_next[b] ? i_row_over_next.act_act : i_row_over_next.pre_act;
      pre_over_next[b] = i_act_hit_next[b] ? i_row_over_next.act_pre : i_col_pre_over_next;
      if (bank_group(i_row_bank_next) == bank_group(bank_t'(b))) begin
        rrd_over_next[b] = i_row_over_next.rrd_group;
      end else begin
        rrd_over_next[b] = i_row_over_next.rrd_other;
      end
    end
  end

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      o_act_done_next[b] = act_done_nxt[b] & ~load_held(act_load_next[b], act_over_next[b]);
      o_implied_done_next[b] =
          implied_done_nxt[b] & ~load_held(col_hit_next[b], i_implied_over_next);
      o_pre_done_next[b] = pre_done_nxt[b] & ~load_held(pre_load_next[b], pre_over_next[b]);
      o_rd_done_next[b] = rd_done_nxt[b] & ~load_held(i_act_hit_next[b], i_row_over_next.act_rd);
      o_wr_done_next[b] = wr_done_nxt[b] & ~load_held(i_act_hit_next[b], i_row_over_next.act_wr);
      o_rrd_done_next[b] = rrd_done_nxt[b] & ~load_held(rrd_hit_next[b], rrd_over_next[b]);
      o_ref_done_next[b] =
          ref_done_nxt[b] & ~load_held(i_ref_hit_next[b], i_row_over_next.ref_bank);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Counters in range
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_check
    a_act_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(act_wait_r[b]) <= WAIT_MAX);
    a_pre_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(pre_wait_r[b]) <= WAIT_MAX);
    a_implied_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(implied_wait_r[b]) <= WAIT_MAX);
  end

  // Done flags against their counters
  localparam int BANK_FLAGS = 7;

  logic [NUM_SLACK-1:0][NUM_BANKS-1:0][BANK_FLAGS-1:0] bank_done_seen;
  logic [NUM_SLACK-1:0][NUM_BANKS-1:0][BANK_FLAGS-1:0] bank_done_want;

  always_comb begin
    for (int s = 0; s < NUM_SLACK; s++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        bank_done_seen[s][b] = {
          act_done_r[b][s],
          pre_done_r[b][s],
          implied_done_r[b][s],
          rd_done_r[b][s],
          wr_done_r[b][s],
          rrd_done_r[b][s],
          ref_done_r[b][s]
        };
        bank_done_want[s][b] = {
          wait_done(tck_t'(act_wait_r[b]), 2'(s)),
          wait_done(tck_t'(pre_wait_r[b]), 2'(s)),
          wait_done(tck_t'(implied_wait_r[b]), 2'(s)),
          wait_done(tck_t'(rd_wait_r[b]), 2'(s)),
          wait_done(tck_t'(wr_wait_r[b]), 2'(s)),
          wait_done(tck_t'(rrd_wait_r[b]), 2'(s)),
          wait_done(ref_wait_r[b], 2'(s))
        };
      end
    end
  end

  a_bank_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bank_done_seen == bank_done_want);

  // Flags with the previous cycle's command, against the larger of the
  // counter and the load that applied at the command's grant. A timing
  // write in between applies only to later commands.
  function automatic tck_t wait_now(tck_t value, logic load, tck_t interval);
    return (load && (interval > value)) ? interval : value;
  endfunction

  logic [NUM_SLACK-1:0][NUM_BANKS-1:0][BANK_FLAGS-1:0] bank_now_seen;
  logic [NUM_SLACK-1:0][NUM_BANKS-1:0][BANK_FLAGS-1:0] bank_now_want;

  always_comb begin
    for (int s = 0; s < NUM_SLACK; s++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        bank_now_seen[s][b] = {
          o_act_done[b][s],
          o_pre_done[b][s],
          o_implied_done[b][s],
          o_rd_done[b][s],
          o_wr_done[b][s],
          o_rrd_done[b][s],
          o_ref_done[b][s]
        };
        bank_now_want[s][b] = {
          wait_done(wait_now(tck_t'(act_wait_r[b]), act_load[b], tck_t'(act_early[b])), 2'(s)),
          wait_done(wait_now(tck_t'(pre_wait_r[b]), pre_load[b], tck_t'(pre_early[b])), 2'(s)),
          wait_done(wait_now(tck_t'(implied_wait_r[b]), col_hit[b], tck_t'(implied_early)), 2'(s)),
          wait_done(
            wait_now(tck_t'(rd_wait_r[b]), i_act_hit[b], tck_t'(i_row_early.act_rd)), 2'(s)
          ),
          wait_done(
            wait_now(tck_t'(wr_wait_r[b]), i_act_hit[b], tck_t'(i_row_early.act_wr)), 2'(s)
          ),
          wait_done(wait_now(tck_t'(rrd_wait_r[b]), rrd_hit[b], tck_t'(rrd_early[b])), 2'(s)),
          wait_done(wait_now(ref_wait_r[b], i_ref_hit[b], i_row_early.ref_bank), 2'(s))
        };
      end
    end
  end

  a_bank_now :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bank_now_seen == bank_now_want);
`endif

endmodule
