// =============================================================================
// cou_timing.sv : bank state and interval tracker of one pseudo-channel
// =============================================================================

module cou_timing
  import cou_pkg::*;
  import cou_timing_pkg::*;
(
    input logic    i_clk,
    input logic    i_rst_n,
    input timing_t i_timing,

    // Commands granted this cycle, at the PHY next cycle, and their path
    input issued_cmd_t [NUM_PHASES-1:0] i_issued,
    input logic        [NUM_PHASES-1:0] i_issued_row_path,

    // Bank state and readiness, possibly one cycle old
    output logic [ NUM_BANKS-1:0]                o_bank_open,
    output logic [ NUM_BANKS-1:0]                o_bank_row_path,
    output row_t [ NUM_BANKS-1:0]                o_bank_row,
    output logic [NUM_PHASES-1:0][NUM_BANKS-1:0] o_ready_act,
    output logic [NUM_PHASES-1:0][NUM_BANKS-1:0] o_ready_pre,
    output logic [NUM_PHASES-1:0][NUM_BANKS-1:0] o_ready_rd,
    output logic [NUM_PHASES-1:0][NUM_BANKS-1:0] o_ready_wr,

    // Legality of every command in this cycle's phases, for the exact check
    // of the arbiter's candidates
    output legal_t o_legal
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  // After a reset every bank is closed and every interval has run out
  localparam legal_t LEGAL_RESET = '{
      act: '1,
      pre: '0,
      rd: '0,
      wr: '0,
      refpb: '1,
      prea: '1,
      mrs: '1
  };

  // ===========================================================================
  // Signals
  // ===========================================================================
  // Load tables, for the grant cycle and one cycle later
  row_load_t   [NUM_PHASES-1:0]                row_load_r;
  col_load_t   [NUM_PHASES-1:0]                col_load_r;
  row_load_t   [NUM_PHASES-1:0]                row_late_r;
  col_load_t   [NUM_PHASES-1:0]                col_late_r;
  row_over_t   [NUM_PHASES-1:0]                row_over_r;
  col_over_t   [NUM_PHASES-1:0]                col_over_r;
  slack_done_t [NUM_PHASES-1:0]                rd_block_next;

  // Bank state
  bank_state_e [ NUM_BANKS-1:0]                state_r;
  bank_state_e [ NUM_BANKS-1:0]                state_nxt;
  row_t        [ NUM_BANKS-1:0]                row_r;
  row_t        [ NUM_BANKS-1:0]                row_nxt;
  logic        [ NUM_BANKS-1:0]                owner_row_r;
  logic        [ NUM_BANKS-1:0]                owner_row_nxt;
  logic        [ NUM_BANKS-1:0]                ref_end;

  // Counter at most each slack once the previous cycle's command is counted
  slack_done_t [ NUM_BANKS-1:0]                act_done;
  slack_done_t [ NUM_BANKS-1:0]                pre_done;
  slack_done_t [ NUM_BANKS-1:0]                implied_done;
  slack_done_t [ NUM_BANKS-1:0]                rd_done;
  slack_done_t [ NUM_BANKS-1:0]                wr_done;
  slack_done_t [ NUM_BANKS-1:0]                rrd_done;
  slack_done_t [ NUM_BANKS-1:0]                ref_done;
  slack_done_t [NUM_GROUPS-1:0]                ccd_done;
  slack_done_t                                 faw_done;
  slack_done_t                                 rtw_done;
  slack_done_t                                 wtr_done;
  slack_done_t                                 rrefd_done;
  slack_done_t                                 rd_bus_done;
  slack_done_t                                 wr_bus_free;

  // The same flags as they will stand next cycle
  slack_done_t [ NUM_BANKS-1:0]                act_done_next;
  slack_done_t [ NUM_BANKS-1:0]                pre_done_next;
  slack_done_t [ NUM_BANKS-1:0]                implied_done_next;
  slack_done_t [ NUM_BANKS-1:0]                rd_done_next;
  slack_done_t [ NUM_BANKS-1:0]                wr_done_next;
  slack_done_t [ NUM_BANKS-1:0]                rrd_done_next;
  slack_done_t [ NUM_BANKS-1:0]                ref_done_next;
  slack_done_t [NUM_GROUPS-1:0]                ccd_done_next;
  slack_done_t                                 faw_done_next;
  slack_done_t                                 rtw_done_next;
  slack_done_t                                 wtr_done_next;
  slack_done_t                                 rrefd_done_next;
  slack_done_t                                 rd_bus_done_next;
  slack_done_t                                 wr_bus_free_next;

  // Commands granted this cycle, for the bank state
  logic        [ NUM_BANKS-1:0]                act_now;
  logic        [ NUM_BANKS-1:0]                pre_now;
  logic        [ NUM_BANKS-1:0]                close_now;
  logic        [ NUM_BANKS-1:0]                rd_now;
  logic        [ NUM_BANKS-1:0]                wr_now;
  logic        [ NUM_BANKS-1:0]                ref_now;
  row_t                                        act_now_row;
  logic                                        act_now_path;
  logic                                        ref_now_short;

  // Commands of the previous cycle, for the counters
  logic                                        row_valid_r;
  logic                                        row_valid_nxt;
  logic                                        row_phase_r;
  logic                                        row_phase_nxt;
  cmd_e                                        row_kind_r;
  cmd_e                                        row_kind_nxt;
  bank_t                                       row_bank_r;
  bank_t                                       row_bank_nxt;
  logic                                        col_valid_r;
  logic                                        col_valid_nxt;
  logic                                        col_phase_r;
  logic                                        col_phase_nxt;
  cmd_e                                        col_kind_nxt;
  bank_t                                       col_bank_r;
  bank_t                                       col_bank_nxt;
  logic                                        col_read_r;
  logic                                        col_read_nxt;
  logic        [NUM_PHASES-1:0]                read_issued_r;
  logic        [NUM_PHASES-1:0]                read_issued_nxt;
  row_load_t                                   row_load;
  col_load_t                                   col_load;
  row_load_t                                   row_early_r;
  col_load_t                                   col_early_r;
  logic        [ NUM_BANKS-1:0]                act_hit_r;
  logic        [ NUM_BANKS-1:0]                pre_hit_r;
  logic        [ NUM_BANKS-1:0]                ref_hit_r;
  logic        [ NUM_BANKS-1:0]                rd_hit_r;
  logic        [ NUM_BANKS-1:0]                wr_hit_r;

  // Slacks of the previous cycle's loads
  row_over_t                                   row_cmd_over_r;
  row_over_t                                   row_cmd_over_nxt;
  slack_done_t                                 implied_over_r;
  slack_done_t                                 implied_over_nxt;
  slack_done_t                                 col_pre_over_r;
  slack_done_t                                 col_pre_over_nxt;
  col_over_t                                   col_pick;
  logic                                        unused_pick;

  // Legality per slack (phases 0 and 1 now, 2 and 3 next cycle)
  logic        [ NUM_SLACK-1:0][NUM_BANKS-1:0] bank_idle;
  logic        [ NUM_SLACK-1:0][NUM_BANKS-1:0] act_ok;
  logic        [ NUM_SLACK-1:0][NUM_BANKS-1:0] pre_ok;
  logic        [ NUM_SLACK-1:0][NUM_BANKS-1:0] rd_ok;
  logic        [ NUM_SLACK-1:0][NUM_BANKS-1:0] wr_ok;
  logic        [NUM_PHASES-1:0][NUM_BANKS-1:0] ref_ok;
  logic        [NUM_PHASES-1:0][NUM_BANKS-1:0] prea_bank_ok;
  logic        [NUM_PHASES-1:0]                prea_ok;
  logic        [NUM_PHASES-1:0]                mrs_ok;

  // Legality of the next cycle, registered for the exact check
  logic        [ NUM_BANKS-1:0]                bank_open_next;
  logic        [NUM_PHASES-1:0][NUM_BANKS-1:0] bank_idle_next;
  logic        [NUM_PHASES-1:0][NUM_BANKS-1:0] prea_bank_next;
  legal_t                                      legal_nxt;
  legal_t                                      legal_r;

  // Ready vectors
  logic        [NUM_PHASES-1:0][NUM_BANKS-1:0] ready_act_r;
  logic        [NUM_PHASES-1:0][NUM_BANKS-1:0] ready_pre_r;
  logic        [NUM_PHASES-1:0][NUM_BANKS-1:0] ready_rd_r;
  logic        [NUM_PHASES-1:0][NUM_BANKS-1:0] ready_wr_r;

  // ===========================================================================
  // Load table
  // ===========================================================================
  cou_timing_load u_load (
      .i_clk          (i_clk),
      .i_timing       (i_timing),
      .o_row_load     (row_load_r),
      .o_col_load     (col_load_r),
      .o_row_late     (row_late_r),
      .o_col_late     (col_late_r),
      .o_row_over     (row_over_r),
      .o_col_over     (col_over_r),
      .o_rd_block_next(rd_block_next)
  );


  // ===========================================================================
  // Issued command decode
  // ===========================================================================
  // The bank state follows the grant at once. The counters take the command
  // one cycle later, from the registered decode and bank hits, with loads
  // one cycle shorter. In that cycle the slacks its full loads exceed hold
  // the done flags through load_held. This keeps the grant off the wide
  // counter updates and the compares off the check.
  always_comb begin
    act_now       = '0;
    pre_now       = '0;
    close_now     = '0;
    ref_now       = '0;
    rd_now        = '0;
    wr_now        = '0;
    act_now_row   = '0;
    act_now_path  = 1'b0;
    ref_now_short = 1'b0;

    for (int p = 0; p < NUM_PHASES; p++) begin
      if (i_issued[p].valid) begin
        unique case (i_issued[p].kind)
          CMD_ACT: begin
            act_now[i_issued[p].bank] = 1'b1;
            act_now_row               = i_issued[p].row;
            act_now_path              = i_issued_row_path[p];
          end
          CMD_PRE: begin
            pre_now[i_issued[p].bank]   = 1'b1;
            close_now[i_issued[p].bank] = 1'b1;
          end
          CMD_PREA: close_now = '1;
          CMD_REFPB: begin
            ref_now[i_issued[p].bank] = 1'b1;
            ref_now_short             = (row_load_r[p].ref_bank == '0);
          end
          CMD_RD:   rd_now[i_issued[p].bank] = 1'b1;
          CMD_RDA: begin
            rd_now[i_issued[p].bank]    = 1'b1;
            close_now[i_issued[p].bank] = 1'b1;
          end
          CMD_WR:   wr_now[i_issued[p].bank] = 1'b1;
          CMD_WRA: begin
            wr_now[i_issued[p].bank]    = 1'b1;
            close_now[i_issued[p].bank] = 1'b1;
          end
          default:  ;
        endcase
      end
    end
  end

  always_comb begin
    row_valid_nxt = 1'b0;
    row_phase_nxt = 1'b0;
    row_kind_nxt  = CMD_NOP;
    row_bank_nxt  = '0;
    col_valid_nxt = 1'b0;
    col_phase_nxt = 1'b0;
    col_kind_nxt  = CMD_NOP;
    col_bank_nxt  = '0;

    for (int p = 0; p < NUM_PHASES; p++) begin
      if (i_issued[p].valid && is_row_kind(i_issued[p].kind)) begin
        row_valid_nxt = 1'b1;
        row_phase_nxt = 1'(p);
        row_kind_nxt  = i_issued[p].kind;
        row_bank_nxt  = i_issued[p].bank;
      end
      if (i_issued[p].valid && is_col_kind(i_issued[p].kind)) begin
        col_valid_nxt = 1'b1;
        col_phase_nxt = 1'(p);
        col_kind_nxt  = i_issued[p].kind;
        col_bank_nxt  = i_issued[p].bank;
      end
      read_issued_nxt[p] = i_issued[p].valid
                        && ((i_issued[p].kind == CMD_RD) || (i_issued[p].kind == CMD_RDA));
    end
  end

  assign col_read_nxt = (col_kind_nxt == CMD_RD) || (col_kind_nxt == CMD_RDA);
  assign row_cmd_over_nxt = row_over_r[row_phase_nxt];
  assign row_load = row_late_r[row_phase_r];
  assign col_load = col_late_r[col_phase_r];


  // ===========================================================================
  // Interval counters
  // ===========================================================================
  cou_timing_bank u_bank (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_row_load         (row_load),
      .i_col_load         (col_load),
      .i_row_early        (row_early_r),
      .i_col_early        (col_early_r),
      .i_row_over         (row_cmd_over_r),
      .i_col_pre_over     (col_pre_over_r),
      .i_implied_over     (implied_over_r),
      .i_row_valid        (row_valid_r),
      .i_row_kind         (row_kind_r),
      .i_row_bank         (row_bank_r),
      .i_col_read         (col_read_r),
      .i_act_hit          (act_hit_r),
      .i_pre_hit          (pre_hit_r),
      .i_ref_hit          (ref_hit_r),
      .i_rd_hit           (rd_hit_r),
      .i_wr_hit           (wr_hit_r),
      .i_row_over_next    (row_cmd_over_nxt),
      .i_col_pre_over_next(col_pre_over_nxt),
      .i_implied_over_next(implied_over_nxt),
      .i_row_valid_next   (row_valid_nxt),
      .i_row_kind_next    (row_kind_nxt),
      .i_row_bank_next    (row_bank_nxt),
      .i_act_hit_next     (act_now),
      .i_pre_hit_next     (pre_now),
      .i_ref_hit_next     (ref_now),
      .i_rd_hit_next      (rd_now),
      .i_wr_hit_next      (wr_now),
      .o_act_done         (act_done),
      .o_pre_done         (pre_done),
      .o_implied_done     (implied_done),
      .o_rd_done          (rd_done),
      .o_wr_done          (wr_done),
      .o_rrd_done         (rrd_done),
      .o_ref_done         (ref_done),
      .o_act_done_next    (act_done_next),
      .o_pre_done_next    (pre_done_next),
      .o_implied_done_next(implied_done_next),
      .o_rd_done_next     (rd_done_next),
      .o_wr_done_next     (wr_done_next),
      .o_rrd_done_next    (rrd_done_next),
      .o_ref_done_next    (ref_done_next),
      .o_ref_end          (ref_end)
  );

  cou_timing_bus u_bus (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_col_load_now    (col_load_r),
      .i_col_over_now    (col_over_r),
      .i_row_load        (row_load),
      .i_col_load        (col_load),
      .i_row_early       (row_early_r),
      .i_col_early       (col_early_r),
      .i_row_over        (row_cmd_over_r),
      .i_col_valid_nxt   (col_valid_nxt),
      .i_col_phase_nxt   (col_phase_nxt),
      .i_col_read_nxt    (col_read_nxt),
      .i_col_bank_nxt    (col_bank_nxt),
      .i_row_valid_nxt   (row_valid_nxt),
      .i_row_kind_nxt    (row_kind_nxt),
      .i_row_over_nxt    (row_cmd_over_nxt),
      .i_read_issued_nxt (read_issued_nxt),
      .i_rd_block_next   (rd_block_next),
      .i_row_valid       (row_valid_r),
      .i_row_kind        (row_kind_r),
      .i_col_valid       (col_valid_r),
      .i_col_phase       (col_phase_r),
      .i_col_bank        (col_bank_r),
      .i_col_read        (col_read_r),
      .i_read_issued     (read_issued_r),
      .o_ccd_done        (ccd_done),
      .o_faw_done        (faw_done),
      .o_rtw_done        (rtw_done),
      .o_wtr_done        (wtr_done),
      .o_rrefd_done      (rrefd_done),
      .o_rd_bus_done     (rd_bus_done),
      .o_wr_bus_free     (wr_bus_free),
      .o_ccd_done_next   (ccd_done_next),
      .o_faw_done_next   (faw_done_next),
      .o_rtw_done_next   (rtw_done_next),
      .o_wtr_done_next   (wtr_done_next),
      .o_rrefd_done_next (rrefd_done_next),
      .o_rd_bus_done_next(rd_bus_done_next),
      .o_wr_bus_free_next(wr_bus_free_next)
  );

  // The slacks of the granted command's loads are picked by phase and kind
  // before the register, which keeps those selects and their fan-out off the
  // check.
  assign col_pick = col_over_r[col_phase_nxt];

  always_comb begin
    col_pre_over_nxt = col_read_nxt ? col_pick.rd_pre : col_pick.wr_pre;
    implied_over_nxt = col_read_nxt ? col_pick.rda_act : col_pick.wra_act;
  end

  // The column slacks of the counters are picked in cou_timing_bus
  assign unused_pick = ^col_pick;

  // Like the load tables these follow the timing registers and need no
  // reset. The loads as they stood at the grant serve only the assertions of
  // the counters, which check the rule that a timing write applies to the
  // intervals that start after it.
  always_ff @(posedge i_clk) begin
    row_cmd_over_r <= row_cmd_over_nxt;
    col_pre_over_r <= col_pre_over_nxt;
    implied_over_r <= implied_over_nxt;
    row_early_r    <= row_load_r[row_phase_nxt];
    col_early_r    <= col_load_r[col_phase_nxt];
  end

  // ===========================================================================
  // Bank state
  // ===========================================================================
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      state_nxt[b]     = state_r[b];
      row_nxt[b]       = row_r[b];
      owner_row_nxt[b] = owner_row_r[b];
      if (act_now[b]) begin
        state_nxt[b]     = BANK_OPEN;
        row_nxt[b]       = act_now_row;
        owner_row_nxt[b] = act_now_path;
      end else if (close_now[b]) begin
        state_nxt[b] = BANK_CLOSED;
      end else if (ref_now[b]) begin
        state_nxt[b] = ref_now_short ? BANK_CLOSED : BANK_REFRESH;
      end else if (state_r[b] == BANK_REFRESH) begin
        state_nxt[b] = ref_end[b] ? BANK_CLOSED : BANK_REFRESH;
      end
    end
  end

  // ===========================================================================
  // State registers
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= {NUM_BANKS{BANK_CLOSED}};
      row_r         <= '0;
      owner_row_r   <= '0;
      row_valid_r   <= 1'b0;
      row_phase_r   <= 1'b0;
      row_kind_r    <= CMD_NOP;
      row_bank_r    <= '0;
      col_valid_r   <= 1'b0;
      col_phase_r   <= 1'b0;
      col_bank_r    <= '0;
      col_read_r    <= 1'b0;
      read_issued_r <= '0;
      act_hit_r     <= '0;
      pre_hit_r     <= '0;
      ref_hit_r     <= '0;
      rd_hit_r      <= '0;
      wr_hit_r      <= '0;
    end else begin
      state_r       <= state_nxt;
      row_r         <= row_nxt;
      owner_row_r   <= owner_row_nxt;
      row_valid_r   <= row_valid_nxt;
      row_phase_r   <= row_phase_nxt;
      row_kind_r    <= row_kind_nxt;
      row_bank_r    <= row_bank_nxt;
      col_valid_r   <= col_valid_nxt;
      col_phase_r   <= col_phase_nxt;
      col_bank_r    <= col_bank_nxt;
      col_read_r    <= col_read_nxt;
      read_issued_r <= read_issued_nxt;
      act_hit_r     <= act_now;
      pre_hit_r     <= pre_now;
      ref_hit_r     <= ref_now;
      rd_hit_r      <= rd_now;
      wr_hit_r      <= wr_now;
    end
  end

  // ===========================================================================
  // Legality
  // ===========================================================================
  // REFPB and MRS need the bank idle as an ACT would find it (precharge
  // done, tRC after its ACT, refresh done), without the ACT-to-ACT spacing
  // of other banks.
  always_comb begin
    for (int s = 0; s < NUM_SLACK; s++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        bank_idle[s][b] = !o_bank_open[b] && act_done[b][s] && implied_done[b][s] && ref_done[b][s];
        act_ok[s][b] = bank_idle[s][b] && rrd_done[b][s] && faw_done[s];
        pre_ok[s][b] = o_bank_open[b] && pre_done[b][s];
        rd_ok[s][b] = o_bank_open[b] && rd_done[b][s] && ccd_done[bank_group(bank_t'(b))][s] &&
            wtr_done[s] && rd_bus_done[s];
        wr_ok[s][b] = o_bank_open[b] && wr_done[b][s] && ccd_done[bank_group(bank_t'(b))][s] &&
            rtw_done[s] && wr_bus_free[s];
      end
    end
  end

  // PREA checks the precharge conditions of every bank. A closed bank has
  // met them unless an RDA or WRA closed it, and then PREA must not come
  // ahead of the implied precharge either.
  always_comb begin
    for (int p = 0; p < NUM_PHASES; p++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        ref_ok[p][b] = bank_idle[p][b] && rrefd_done[p];
        prea_bank_ok[p][b] = pre_done[b][p] && ref_done[b][p];
      end
      prea_ok[p] = &prea_bank_ok[p];
      mrs_ok[p]  = &bank_idle[p];
    end
  end

  // ===========================================================================
  // Legality of the next cycle
  // ===========================================================================
  // The terms above for phases 0 and 1, formed from the values that the bank
  // state and the flags take at the clock edge and registered, so that the
  // exact check of the next cycle starts from registers. The commands
  // granted this cycle reach only the last terms.
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_open_next[b] = (state_nxt[b] == BANK_OPEN);
    end

    for (int p = 0; p < NUM_PHASES; p++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        bank_idle_next[p][b] = act_done_next[b][p] && implied_done_next[b][p]
                            && ref_done_next[b][p] && !bank_open_next[b];
        legal_nxt.act[p][b] = rrd_done_next[b][p] && faw_done_next[p] && bank_idle_next[p][b];
        legal_nxt.pre[p][b] = pre_done_next[b][p] && bank_open_next[b];
        legal_nxt.rd[p][b] = ccd_done_next[bank_group(bank_t'(b))][p] && wtr_done_next[p] &&
            rd_bus_done_next[p] && rd_done_next[b][p] && bank_open_next[b];
        legal_nxt.wr[p][b] = ccd_done_next[bank_group(bank_t'(b))][p] && rtw_done_next[p] &&
            wr_bus_free_next[p] && wr_done_next[b][p] && bank_open_next[b];
        legal_nxt.refpb[p][b] = rrefd_done_next[p] && bank_idle_next[p][b];
        prea_bank_next[p][b] = pre_done_next[b][p] && ref_done_next[b][p];
      end
      legal_nxt.prea[p] = &prea_bank_next[p];
      legal_nxt.mrs[p]  = &bank_idle_next[p];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      legal_r <= LEGAL_RESET;
    end else begin
      legal_r <= legal_nxt;
    end
  end

  assign o_legal = legal_r;

  // ===========================================================================
  // Ready vectors
  // ===========================================================================
  // Registered from the current state one cycle ahead, so they miss only the
  // commands granted in the cycle before they are seen.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_act_r <= '0;
      ready_pre_r <= '0;
      ready_rd_r  <= '0;
      ready_wr_r  <= '0;
    end else begin
      for (int p = 0; p < NUM_PHASES; p++) begin
        ready_act_r[p] <= act_ok[p+CYCLE_TCK];
        ready_pre_r[p] <= pre_ok[p+CYCLE_TCK];
        ready_rd_r[p]  <= rd_ok[p+CYCLE_TCK];
        ready_wr_r[p]  <= wr_ok[p+CYCLE_TCK];
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      o_bank_open[b]     = (state_r[b] == BANK_OPEN);
      o_bank_row_path[b] = (state_r[b] == BANK_OPEN) && owner_row_r[b];
    end
  end

  assign o_bank_row  = row_r;
  assign o_ready_act = ready_act_r;
  assign o_ready_pre = ready_pre_r;
  assign o_ready_rd  = ready_rd_r;
  assign o_ready_wr  = ready_wr_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  function automatic logic issued_ok(cmd_e kind, bank_t bank, int p);
    unique case (kind)
      CMD_ACT:         return act_ok[p][bank];
      CMD_PRE:         return pre_ok[p][bank];
      CMD_PREA:        return prea_ok[p];
      CMD_REFPB:       return ref_ok[p][bank];
      CMD_MRS:         return mrs_ok[p];
      CMD_RD, CMD_RDA: return rd_ok[p][bank];
      CMD_WR, CMD_WRA: return wr_ok[p][bank];
      default:         return 1'b0;
    endcase
  endfunction

  logic [NUM_PHASES-1:0] issued_row;
  logic [NUM_PHASES-1:0] issued_col;

  always_comb begin
    for (int p = 0; p < NUM_PHASES; p++) begin
      issued_row[p] = i_issued[p].valid && is_row_kind(i_issued[p].kind);
      issued_col[p] = i_issued[p].valid && is_col_kind(i_issued[p].kind);
    end
  end

  // Every issued command passes the exact check
  for (genvar p = 0; p < NUM_PHASES; p++) begin : g_issue_check
    a_issued_legal :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issued[p].valid |-> issued_ok(
        i_issued[p].kind, i_issued[p].bank, p
    ));
  end

  // One column and one row-class command at most, in different phases
  a_one_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(&issued_row));
  a_one_col :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(&issued_col));
  a_known_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (issued_row | issued_col) == {i_issued[1].valid, i_issued[0].valid});
  a_no_same_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (row_valid_r && col_valid_r) |-> (row_bank_r != col_bank_r));
  a_no_prea_mrs_with_col :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (row_valid_r && col_valid_r) |-> !(row_kind_r inside {CMD_PREA, CMD_MRS}));

  // Bank state against counters
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_check
    a_state_legal :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r[b] inside {BANK_CLOSED, BANK_OPEN, BANK_REFRESH});
    a_refresh_counts :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r[b] == BANK_REFRESH) == !ref_done[b][0]);
  end

  // Owning path. Admission keeps the two paths off each other's banks, so
  // an offer to an open bank of the other path is an ordering fault.
  for (genvar p = 0; p < NUM_PHASES; p++) begin : g_owner_check
    a_owner_issued :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (issued_col[p] || (i_issued[p].valid && (i_issued[p].kind == CMD_PRE)))
      |-> (owner_row_r[i_issued[p].bank] == i_issued_row_path[p]));
    a_row_path_kinds :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_issued_row_path[p] |-> i_issued[p].valid
                               && (i_issued[p].kind inside {CMD_ACT, CMD_RD, CMD_RDA, CMD_WR, CMD_WRA}));
  end
  // The registered legality is the legality of the current state
  legal_t legal_now;

  always_comb begin
    for (int p = 0; p < NUM_PHASES; p++) begin
      legal_now.act[p]   = act_ok[p];
      legal_now.pre[p]   = pre_ok[p];
      legal_now.rd[p]    = rd_ok[p];
      legal_now.wr[p]    = wr_ok[p];
      legal_now.refpb[p] = ref_ok[p];
      legal_now.prea[p]  = prea_ok[p];
      legal_now.mrs[p]   = mrs_ok[p];
    end
  end

  a_legal_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) legal_r == legal_now);

  // Reference interval checker
  cou_timing_ref u_ref (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_timing         (i_timing),
      .i_issued         (i_issued),
      .i_issued_row_path(i_issued_row_path),
      .i_bank_open      (o_bank_open)
  );
`endif

endmodule
