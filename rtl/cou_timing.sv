// =============================================================================
// cou_timing.sv : bank state and interval tracker of one pseudo-channel
// =============================================================================

module cou_timing
  import cou_pkg::*;
  import cou_timing_pkg::*;
#(
    parameter int NUM_COL_CHK = 2,
    parameter int NUM_ROW_CHK = 4,

    // Assert that no offer reaches a bank owned by the other path. Off in a
    // unit testbench that proposes every bank to both paths.
    parameter bit OFFER_CHECK = 1'b1
) (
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

    // Exact check of the arbiter's candidates against current state
    input  cmd_e  [NUM_COL_CHK-1:0]                 i_chk_col_kind,
    input  bank_t [NUM_COL_CHK-1:0]                 i_chk_col_bank,
    input  logic  [NUM_COL_CHK-1:0]                 i_chk_col_row_path,
    input  cmd_e  [NUM_ROW_CHK-1:0]                 i_chk_row_kind,
    input  bank_t [NUM_ROW_CHK-1:0]                 i_chk_row_bank,
    input  logic  [NUM_ROW_CHK-1:0]                 i_chk_row_row_path,
    output logic  [NUM_COL_CHK-1:0][NUM_PHASES-1:0] o_chk_col_ok,
    output logic  [NUM_ROW_CHK-1:0][NUM_PHASES-1:0] o_chk_row_ok
);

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


  // Per bank
  bank_state_e [ NUM_BANKS-1:0]                state_r;
  bank_state_e [ NUM_BANKS-1:0]                state_nxt;
  row_t        [ NUM_BANKS-1:0]                row_r;
  row_t        [ NUM_BANKS-1:0]                row_nxt;
  logic        [ NUM_BANKS-1:0]                owner_row_r;
  logic        [ NUM_BANKS-1:0]                owner_row_nxt;
  wait_t       [ NUM_BANKS-1:0]                act_wait_r;
  wait_t       [ NUM_BANKS-1:0]                act_wait_nxt;
  wait_t       [ NUM_BANKS-1:0]                pre_wait_r;
  wait_t       [ NUM_BANKS-1:0]                pre_wait_nxt;
  wait_t       [ NUM_BANKS-1:0]                implied_wait_r;
  wait_t       [ NUM_BANKS-1:0]                implied_wait_nxt;
  short_wait_t [ NUM_BANKS-1:0]                rd_wait_r;
  short_wait_t [ NUM_BANKS-1:0]                rd_wait_nxt;
  short_wait_t [ NUM_BANKS-1:0]                wr_wait_r;
  short_wait_t [ NUM_BANKS-1:0]                wr_wait_nxt;
  short_wait_t [ NUM_BANKS-1:0]                rrd_wait_r;
  short_wait_t [ NUM_BANKS-1:0]                rrd_wait_nxt;
  tck_t        [ NUM_BANKS-1:0]                ref_wait_r;
  tck_t        [ NUM_BANKS-1:0]                ref_wait_nxt;

  // Counter at most each slack, per bank
  slack_done_t [ NUM_BANKS-1:0]                act_done_r;
  slack_done_t [ NUM_BANKS-1:0]                act_done_nxt;
  slack_done_t [ NUM_BANKS-1:0]                pre_done_r;
  slack_done_t [ NUM_BANKS-1:0]                pre_done_nxt;
  slack_done_t [ NUM_BANKS-1:0]                implied_done_r;
  slack_done_t [ NUM_BANKS-1:0]                implied_done_nxt;
  slack_done_t [ NUM_BANKS-1:0]                rd_done_r;
  slack_done_t [ NUM_BANKS-1:0]                rd_done_nxt;
  slack_done_t [ NUM_BANKS-1:0]                wr_done_r;
  slack_done_t [ NUM_BANKS-1:0]                wr_done_nxt;
  slack_done_t [ NUM_BANKS-1:0]                rrd_done_r;
  slack_done_t [ NUM_BANKS-1:0]                rrd_done_nxt;
  slack_done_t [ NUM_BANKS-1:0]                ref_done_r;
  slack_done_t [ NUM_BANKS-1:0]                ref_done_nxt;

  // Per bank group
  short_wait_t [NUM_GROUPS-1:0]                ccd_wait_r;
  short_wait_t [NUM_GROUPS-1:0]                ccd_wait_nxt;
  slack_done_t [NUM_GROUPS-1:0]                ccd_done_r;
  slack_done_t [NUM_GROUPS-1:0]                ccd_done_nxt;

  // Per pseudo-channel
  short_wait_t [  FAW_ACTS-1:0]                faw_wait_r;
  short_wait_t [  FAW_ACTS-1:0]                faw_wait_nxt;
  short_wait_t                                 rtw_wait_r;
  short_wait_t                                 rtw_wait_nxt;
  wait_t                                       wtr_wait_r;
  wait_t                                       wtr_wait_nxt;
  short_wait_t                                 rrefd_wait_r;
  short_wait_t                                 rrefd_wait_nxt;
  wait_t                                       rd_bus_wait_r;
  wait_t                                       rd_bus_wait_nxt;
  wait_t                                       wr_bus_wait_r;
  wait_t                                       wr_bus_wait_nxt;
  bus_window_t                                 wr_block_r;
  bus_window_t                                 wr_block_nxt;
  logic        [NUM_PHASES-1:0]                read_issued_r;
  logic        [NUM_PHASES-1:0]                read_issued_nxt;
  bus_window_t                                 wr_block_now;
  slack_done_t                                 faw_done_r;
  slack_done_t                                 faw_done_nxt;
  slack_done_t                                 rtw_done_r;
  slack_done_t                                 rtw_done_nxt;
  slack_done_t                                 wtr_done_r;
  slack_done_t                                 wtr_done_nxt;
  slack_done_t                                 rrefd_done_r;
  slack_done_t                                 rrefd_done_nxt;
  slack_done_t                                 rd_bus_done_r;
  slack_done_t                                 rd_bus_done_nxt;
  slack_done_t                                 wr_bus_done_r;
  slack_done_t                                 wr_bus_done_nxt;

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
  slack_done_t                                 faw_next_done_r;
  slack_done_t                                 faw_next_done_nxt;
  slack_done_t                                 rtw_done;
  slack_done_t                                 wtr_done;
  slack_done_t                                 rrefd_done;
  slack_done_t                                 rd_bus_done;
  slack_done_t                                 wr_bus_done;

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
  row_load_t                                   row_load;
  col_load_t                                   col_load;
  row_load_t                                   row_early;
  col_load_t                                   col_early;

  // Per-bank events and loads
  logic        [ NUM_BANKS-1:0]                act_hit_r;
  logic        [ NUM_BANKS-1:0]                pre_hit_r;
  logic                                        prea_hit;
  logic        [ NUM_BANKS-1:0]                ref_hit_r;
  logic        [ NUM_BANKS-1:0]                rd_hit_r;
  logic        [ NUM_BANKS-1:0]                wr_hit_r;
  logic        [ NUM_BANKS-1:0]                rrd_hit;
  logic        [ NUM_BANKS-1:0]                act_load;
  logic        [ NUM_BANKS-1:0]                pre_load;
  logic        [ NUM_BANKS-1:0]                col_hit;
  wait_t                                       implied_value;
  wait_t       [ NUM_BANKS-1:0]                act_value;
  wait_t       [ NUM_BANKS-1:0]                pre_value;
  short_wait_t [ NUM_BANKS-1:0]                rrd_value;
  short_wait_t [NUM_GROUPS-1:0]                ccd_value;
  wait_t                                       implied_early;
  wait_t       [ NUM_BANKS-1:0]                act_early;
  wait_t       [ NUM_BANKS-1:0]                pre_early;
  short_wait_t [ NUM_BANKS-1:0]                rrd_early;
  short_wait_t [NUM_GROUPS-1:0]                ccd_early;
  row_over_t                                   row_cmd_over_r;
  slack_done_t                                 ccd_group_over_r;
  slack_done_t                                 ccd_other_over_r;
  slack_done_t                                 ccd_group_over_nxt;
  slack_done_t                                 ccd_other_over_nxt;
  slack_done_t                                 implied_over_r;
  slack_done_t                                 implied_over_nxt;
  slack_done_t                                 col_pre_over_r;
  slack_done_t                                 col_pre_over_nxt;
  slack_done_t                                 rtw_held_r;
  slack_done_t                                 rtw_held_nxt;
  slack_done_t                                 wtr_held_r;
  slack_done_t                                 wtr_held_nxt;
  slack_done_t                                 rd_bus_held_r;
  slack_done_t                                 rd_bus_held_nxt;
  slack_done_t                                 wr_bus_held_r;
  slack_done_t                                 wr_bus_held_nxt;
  slack_done_t [ NUM_BANKS-1:0]                act_over;
  slack_done_t [ NUM_BANKS-1:0]                pre_over;
  slack_done_t [ NUM_BANKS-1:0]                rrd_over;
  slack_done_t [NUM_GROUPS-1:0]                ccd_over;
  bus_window_t [NUM_PHASES-1:0]                rd_block_wr;
  logic        [NUM_PHASES-1:0]                rd_beyond_window;

  // Legality per slack (phases 0 and 1 now, 2 and 3 next cycle)
  logic        [ NUM_SLACK-1:0][NUM_BANKS-1:0] bank_idle;
  logic        [ NUM_SLACK-1:0][NUM_BANKS-1:0] act_ok;
  logic        [ NUM_SLACK-1:0][NUM_BANKS-1:0] pre_ok;
  logic        [ NUM_SLACK-1:0][NUM_BANKS-1:0] rd_ok;
  logic        [ NUM_SLACK-1:0][NUM_BANKS-1:0] wr_ok;
  logic        [ NUM_SLACK-1:0]                wr_bus_free;
  logic        [NUM_PHASES-1:0][NUM_BANKS-1:0] ref_ok;
  logic        [NUM_PHASES-1:0][NUM_BANKS-1:0] prea_bank_ok;
  logic        [NUM_PHASES-1:0]                prea_ok;
  logic        [NUM_PHASES-1:0]                mrs_ok;

  // Ready vectors
  logic        [NUM_PHASES-1:0][NUM_BANKS-1:0] ready_act_r;
  logic        [NUM_PHASES-1:0][NUM_BANKS-1:0] ready_pre_r;
  logic        [NUM_PHASES-1:0][NUM_BANKS-1:0] ready_rd_r;
  logic        [NUM_PHASES-1:0][NUM_BANKS-1:0] ready_wr_r;

  // ===========================================================================
  // Load table
  // ===========================================================================
  cou_timing_load u_load (
      .i_clk     (i_clk),
      .i_timing  (i_timing),
      .o_row_load(row_load_r),
      .o_col_load(col_load_r),
      .o_row_late(row_late_r),
      .o_col_late(col_late_r),
      .o_row_over(row_over_r),
      .o_col_over(col_over_r)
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
  assign row_load = row_late_r[row_phase_r];
  assign col_load = col_late_r[col_phase_r];
  assign row_early = row_load_r[row_phase_r];
  assign col_early = col_load_r[col_phase_r];

  // An ACT reaches the four-activate window only once it is counted, because
  // the window is checked on its fourth-newest entry.
  logic unused_early;
  assign unused_early = ^row_early.faw;

  // ===========================================================================
  // Per-bank state and counters
  // ===========================================================================
  // A row-class and a column command never meet on one bank in a cycle, and
  // PREA never shares a cycle with a column command, so each bank takes at
  // most one load per counter.
  assign prea_hit = row_valid_r && (row_kind_r == CMD_PREA);

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      rrd_hit[b] = row_valid_r && (row_kind_r == CMD_ACT) && !act_hit_r[b];
    end
  end

  // Load values per bank, for the counters and for the flags they hold now
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (act_hit_r[b]) begin
        act_value[b] = row_load.act_act;
        act_early[b] = row_early.act_act;
        act_over[b]  = row_cmd_over_r.act_act;
      end else begin
        act_value[b] = row_load.pre_act;
        act_early[b] = row_early.pre_act;
        act_over[b]  = row_cmd_over_r.pre_act;
      end

      if (act_hit_r[b]) begin
        pre_value[b] = wait_t'(row_load.act_pre);
        pre_early[b] = wait_t'(row_early.act_pre);
        pre_over[b]  = row_cmd_over_r.act_pre;
      end else if (col_read_r) begin
        pre_value[b] = col_load.rd_pre;
        pre_early[b] = col_early.rd_pre;
        pre_over[b]  = col_pre_over_r;
      end else begin
        pre_value[b] = col_load.wr_pre;
        pre_early[b] = col_early.wr_pre;
        pre_over[b]  = col_pre_over_r;
      end

      if (bank_group(row_bank_r) == bank_group(bank_t'(b))) begin
        rrd_value[b] = row_load.rrd_group;
        rrd_early[b] = row_early.rrd_group;
        rrd_over[b]  = row_cmd_over_r.rrd_group;
      end else begin
        rrd_value[b] = row_load.rrd_other;
        rrd_early[b] = row_early.rrd_other;
        rrd_over[b]  = row_cmd_over_r.rrd_other;
      end
    end
  end

  // Counters per bank. implied_wait_r runs to tRP after the latest RD or WR
  // precharge condition of the bank, the earliest ACT after an implied
  // precharge (ACT + tRAS + tRP is in act_wait_r already). ACT, REFPB and
  // MRS all wait for it. After a PRE or PREA it runs out no later than
  // act_wait_r, so only a bank closed by RDA or WRA is held by it.
  //
  // Each counter also keeps a registered flag per slack, set when its next
  // value is at most that slack. The legality terms read the flags, which
  // keeps the wide zero compares of the counters off the grant path.
  assign implied_value = col_read_r ? col_load.rda_act : col_load.wra_act;
  assign implied_early = col_read_r ? col_early.rda_act : col_early.wra_act;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      act_load[b] = act_hit_r[b] || pre_hit_r[b] || prea_hit;
      pre_load[b] = act_hit_r[b] || rd_hit_r[b] || wr_hit_r[b];
      col_hit[b]  = rd_hit_r[b] || wr_hit_r[b];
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
          short_wait_t'(wait_next(tck_t'(rd_wait_r[b]), act_hit_r[b], tck_t'(row_load.act_rd)));
      rd_done_nxt[b] = done_next(tck_t'(rd_wait_r[b]), act_hit_r[b], tck_t'(row_load.act_rd));
      wr_wait_nxt[b] =
          short_wait_t'(wait_next(tck_t'(wr_wait_r[b]), act_hit_r[b], tck_t'(row_load.act_wr)));
      wr_done_nxt[b] = done_next(tck_t'(wr_wait_r[b]), act_hit_r[b], tck_t'(row_load.act_wr));
      rrd_wait_nxt[b] =
          short_wait_t'(wait_next(tck_t'(rrd_wait_r[b]), rrd_hit[b], tck_t'(rrd_value[b])));
      rrd_done_nxt[b] = done_next(tck_t'(rrd_wait_r[b]), rrd_hit[b], tck_t'(rrd_value[b]));
      ref_wait_nxt[b] = wait_next(ref_wait_r[b], ref_hit_r[b], row_load.ref_bank);
      ref_done_nxt[b] = done_next(ref_wait_r[b], ref_hit_r[b], row_load.ref_bank);
    end
  end

  // Flags with the previous cycle's command counted
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      act_done[b] = act_done_r[b] & ~load_held(act_load[b], act_over[b]);
      implied_done[b] = implied_done_r[b] & ~load_held(col_hit[b], implied_over_r);
      pre_done[b] = pre_done_r[b] & ~load_held(pre_load[b], pre_over[b]);
      rd_done[b] = rd_done_r[b] & ~load_held(act_hit_r[b], row_cmd_over_r.act_rd);
      wr_done[b] = wr_done_r[b] & ~load_held(act_hit_r[b], row_cmd_over_r.act_wr);
      rrd_done[b] = rrd_done_r[b] & ~load_held(rrd_hit[b], rrd_over[b]);
      ref_done[b] = ref_done_r[b] & ~load_held(ref_hit_r[b], row_cmd_over_r.ref_bank);
    end
  end

  // Bank state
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
        state_nxt[b] = ref_done_nxt[b][0] ? BANK_CLOSED : BANK_REFRESH;
      end
    end
  end

  // ===========================================================================
  // Per-group and channel counters
  // ===========================================================================
  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (bank_group(col_bank_r) == group_t'(g)) begin
        ccd_value[g] = col_load.ccd_group;
        ccd_early[g] = col_early.ccd_group;
        ccd_over[g]  = ccd_group_over_r;
      end else begin
        ccd_value[g] = col_load.ccd_other;
        ccd_early[g] = col_early.ccd_other;
        ccd_over[g]  = ccd_other_over_r;
      end
    end
  end

  always_comb begin
    logic                act_any;
    logic                ref_any;
    tck_t [FAW_ACTS-1:0] faw_shift;
    logic                rd_bus_load;
    tck_t                rd_bus_value;
    logic                wr_bus_load;
    tck_t                wr_bus_value;

    act_any = row_valid_r && (row_kind_r == CMD_ACT);
    ref_any = row_valid_r && (row_kind_r == CMD_REFPB);

    // Column to column
    for (int g = 0; g < NUM_GROUPS; g++) begin
      ccd_wait_nxt[g] =
          short_wait_t'(wait_next(tck_t'(ccd_wait_r[g]), col_valid_r, tck_t'(ccd_value[g])));
      ccd_done_nxt[g] = done_next(tck_t'(ccd_wait_r[g]), col_valid_r, tck_t'(ccd_value[g]));
      ccd_done[g] = ccd_done_r[g] & ~load_held(col_valid_r, ccd_over[g]);
    end

    // Four-activate window, newest first
    for (int i = 0; i < FAW_ACTS; i++) begin
      if (act_any && (i > 0)) begin
        faw_shift[i] = tck_t'(faw_wait_r[i-1]);
      end else begin
        faw_shift[i] = tck_t'(faw_wait_r[i]);
      end
      faw_wait_nxt[i] = short_wait_t'(wait_next(faw_shift[i], 1'b0, '0));
    end
    if (act_any) begin
      faw_wait_nxt[0] = row_load.faw;
    end
    faw_done_nxt = done_next(faw_shift[FAW_ACTS-1], 1'b0, '0);
    faw_next_done_nxt = done_next(faw_shift[FAW_ACTS-2], 1'b0, '0);

    // An ACT of the previous cycle is not yet in the window, so the oldest of
    // the four is the one next to it.
    faw_done = act_any ? faw_next_done_r : faw_done_r;

    // Turnarounds and refresh spacing
    rtw_wait_nxt = short_wait_t
        '(wait_next(tck_t'(rtw_wait_r), col_valid_r && col_read_r, tck_t'(col_load.rd_wr)));
    rtw_done_nxt = done_next(tck_t'(rtw_wait_r), col_valid_r && col_read_r, tck_t'(col_load.rd_wr));
    wtr_wait_nxt =
        wait_t'(wait_next(tck_t'(wtr_wait_r), col_valid_r && !col_read_r, tck_t'(col_load.wr_rd)));
    wtr_done_nxt =
        done_next(tck_t'(wtr_wait_r), col_valid_r && !col_read_r, tck_t'(col_load.wr_rd));
    rrefd_wait_nxt =
        short_wait_t'(wait_next(tck_t'(rrefd_wait_r), ref_any, tck_t'(row_load.ref_ref)));
    rrefd_done_nxt = done_next(tck_t'(rrefd_wait_r), ref_any, tck_t'(row_load.ref_ref));
    rtw_done = rtw_done_r & ~rtw_held_r;
    wtr_done = wtr_done_r & ~wtr_held_r;
    rrefd_done = rrefd_done_r & ~load_held(ref_any, row_cmd_over_r.ref_ref);

    // Data bus, reads. A read burst always lands after every earlier burst,
    // because WR to RD already spaces it past the write burst.
    rd_bus_load = col_valid_r;
    rd_bus_value = col_read_r ? tck_t'(col_load.same_bus) : tck_t'(col_load.wr_bus_rd);
    rd_bus_wait_nxt = wait_t'(wait_next(tck_t'(rd_bus_wait_r), rd_bus_load, rd_bus_value));
    rd_bus_done_nxt = done_next(tck_t'(rd_bus_wait_r), rd_bus_load, rd_bus_value);
    rd_bus_done = rd_bus_done_r & ~rd_bus_held_r;

    // Data bus, writes. A write burst can fit ahead of an earlier read burst
    // when RL > WL + tRTW + 1, so each read blocks only the three write slots
    // whose bursts would overlap its own. A read whose slots lie beyond the
    // map blocks every write until its burst ends instead.
    wr_bus_load = col_valid_r && (!col_read_r || rd_beyond_window[col_phase_r]);
    wr_bus_value = col_read_r ? tck_t'(col_load.rd_bus_wr) : tck_t'(col_load.same_bus);
    wr_bus_wait_nxt = wait_t'(wait_next(tck_t'(wr_bus_wait_r), wr_bus_load, wr_bus_value));
    wr_bus_done_nxt = done_next(tck_t'(wr_bus_wait_r), wr_bus_load, wr_bus_value);
    wr_bus_done = wr_bus_done_r & ~wr_bus_held_r;

    // Write slots blocked by the reads up to the previous cycle
    wr_block_now = wr_block_r;
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (read_issued_r[p]) begin
        wr_block_now = wr_block_now | rd_block_wr[p];
      end
    end
    wr_block_nxt = wr_block_now >> CYCLE_TCK;
  end

  // Write slots of the next cycle onward that a read in phase p blocks,
  // [lead - 3, lead - 1] with lead = RL - WL + p
  always_comb begin
    for (int p = 0; p < NUM_PHASES; p++) begin
      logic [BUS_WINDOW+2:0] lead_hot;
      for (int j = 0; j < BUS_WINDOW + 3; j++) begin
        lead_hot[j] = (col_load_r[p].rd_bus_wr == wait_t'(j));
      end
      for (int k = 0; k < BUS_WINDOW; k++) begin
        rd_block_wr[p][k] = |lead_hot[k+1+:3];
      end
      rd_beyond_window[p] = (col_load_r[p].rd_bus_wr > wait_t'(BUS_WINDOW));
    end
  end

  // The slacks of the granted command's loads are picked by phase and kind
  // before the register, which keeps those selects and their fan-out off the
  // check.
  always_comb begin
    col_over_t col_pick;
    col_pick = col_over_r[col_phase_nxt];
    ccd_group_over_nxt = col_pick.ccd_group;
    ccd_other_over_nxt = col_pick.ccd_other;
    col_pre_over_nxt = col_read_nxt ? col_pick.rd_pre : col_pick.wr_pre;
    implied_over_nxt = col_read_nxt ? col_pick.rda_act : col_pick.wra_act;
    rtw_held_nxt = load_held(col_valid_nxt && col_read_nxt, col_pick.rd_wr);
    wtr_held_nxt = load_held(col_valid_nxt && !col_read_nxt, col_pick.wr_rd);
    rd_bus_held_nxt =
        load_held(col_valid_nxt, col_read_nxt ? col_pick.same_bus : col_pick.wr_bus_rd);
    wr_bus_held_nxt = load_held(
      col_valid_nxt && (!col_read_nxt || rd_beyond_window[col_phase_nxt]),
      col_read_nxt ? col_pick.rd_bus_wr : col_pick.same_bus
    );
  end

  // Like the load tables these follow the timing registers and need no reset
  always_ff @(posedge i_clk) begin
    row_cmd_over_r   <= row_over_r[row_phase_nxt];
    ccd_group_over_r <= ccd_group_over_nxt;
    ccd_other_over_r <= ccd_other_over_nxt;
    col_pre_over_r   <= col_pre_over_nxt;
    implied_over_r   <= implied_over_nxt;
  end

  // ===========================================================================
  // State registers
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r         <= {NUM_BANKS{BANK_CLOSED}};
      row_r           <= '0;
      owner_row_r     <= '0;
      act_wait_r      <= '0;
      pre_wait_r      <= '0;
      implied_wait_r  <= '0;
      rd_wait_r       <= '0;
      wr_wait_r       <= '0;
      rrd_wait_r      <= '0;
      ref_wait_r      <= '0;
      ccd_wait_r      <= '0;
      faw_wait_r      <= '0;
      rtw_wait_r      <= '0;
      wtr_wait_r      <= '0;
      rrefd_wait_r    <= '0;
      rd_bus_wait_r   <= '0;
      wr_bus_wait_r   <= '0;
      wr_block_r      <= '0;
      row_valid_r     <= 1'b0;
      row_phase_r     <= 1'b0;
      row_kind_r      <= CMD_NOP;
      row_bank_r      <= '0;
      col_valid_r     <= 1'b0;
      col_phase_r     <= 1'b0;
      col_bank_r      <= '0;
      read_issued_r   <= '0;
      rtw_held_r      <= '0;
      wtr_held_r      <= '0;
      rd_bus_held_r   <= '0;
      wr_bus_held_r   <= '0;
      col_read_r      <= 1'b0;
      act_hit_r       <= '0;
      pre_hit_r       <= '0;
      ref_hit_r       <= '0;
      rd_hit_r        <= '0;
      wr_hit_r        <= '0;
      act_done_r      <= '1;
      pre_done_r      <= '1;
      implied_done_r  <= '1;
      rd_done_r       <= '1;
      wr_done_r       <= '1;
      rrd_done_r      <= '1;
      ref_done_r      <= '1;
      ccd_done_r      <= '1;
      faw_done_r      <= '1;
      faw_next_done_r <= '1;
      rtw_done_r      <= '1;
      wtr_done_r      <= '1;
      rrefd_done_r    <= '1;
      rd_bus_done_r   <= '1;
      wr_bus_done_r   <= '1;
    end else begin
      state_r         <= state_nxt;
      row_r           <= row_nxt;
      owner_row_r     <= owner_row_nxt;
      act_wait_r      <= act_wait_nxt;
      pre_wait_r      <= pre_wait_nxt;
      implied_wait_r  <= implied_wait_nxt;
      rd_wait_r       <= rd_wait_nxt;
      wr_wait_r       <= wr_wait_nxt;
      rrd_wait_r      <= rrd_wait_nxt;
      ref_wait_r      <= ref_wait_nxt;
      ccd_wait_r      <= ccd_wait_nxt;
      faw_wait_r      <= faw_wait_nxt;
      rtw_wait_r      <= rtw_wait_nxt;
      wtr_wait_r      <= wtr_wait_nxt;
      rrefd_wait_r    <= rrefd_wait_nxt;
      rd_bus_wait_r   <= rd_bus_wait_nxt;
      wr_bus_wait_r   <= wr_bus_wait_nxt;
      wr_block_r      <= wr_block_nxt;
      act_done_r      <= act_done_nxt;
      pre_done_r      <= pre_done_nxt;
      implied_done_r  <= implied_done_nxt;
      rd_done_r       <= rd_done_nxt;
      wr_done_r       <= wr_done_nxt;
      rrd_done_r      <= rrd_done_nxt;
      ref_done_r      <= ref_done_nxt;
      ccd_done_r      <= ccd_done_nxt;
      faw_done_r      <= faw_done_nxt;
      faw_next_done_r <= faw_next_done_nxt;
      rtw_done_r      <= rtw_done_nxt;
      wtr_done_r      <= wtr_done_nxt;
      rrefd_done_r    <= rrefd_done_nxt;
      rd_bus_done_r   <= rd_bus_done_nxt;
      wr_bus_done_r   <= wr_bus_done_nxt;
      row_valid_r     <= row_valid_nxt;
      row_phase_r     <= row_phase_nxt;
      row_kind_r      <= row_kind_nxt;
      row_bank_r      <= row_bank_nxt;
      col_valid_r     <= col_valid_nxt;
      col_phase_r     <= col_phase_nxt;
      col_bank_r      <= col_bank_nxt;
      read_issued_r   <= read_issued_nxt;
      rtw_held_r      <= rtw_held_nxt;
      wtr_held_r      <= wtr_held_nxt;
      rd_bus_held_r   <= rd_bus_held_nxt;
      wr_bus_held_r   <= wr_bus_held_nxt;
      col_read_r      <= col_read_nxt;
      act_hit_r       <= act_now;
      pre_hit_r       <= pre_now;
      ref_hit_r       <= ref_now;
      rd_hit_r        <= rd_now;
      wr_hit_r        <= wr_now;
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
      wr_bus_free[s] = wr_bus_done[s] && !wr_block_now[s];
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
  // Exact check
  // ===========================================================================
  // A column command or PRE passes only from the path that opened the bank
  always_comb begin
    for (int c = 0; c < NUM_COL_CHK; c++) begin
      logic owner_ok;
      owner_ok = (owner_row_r[i_chk_col_bank[c]] == i_chk_col_row_path[c]);
      for (int p = 0; p < NUM_PHASES; p++) begin
        unique case (i_chk_col_kind[c])
          CMD_RD, CMD_RDA: o_chk_col_ok[c][p] = rd_ok[p][i_chk_col_bank[c]] && owner_ok;
          CMD_WR, CMD_WRA: o_chk_col_ok[c][p] = wr_ok[p][i_chk_col_bank[c]] && owner_ok;
          default:         o_chk_col_ok[c][p] = 1'b0;
        endcase
      end
    end

    for (int c = 0; c < NUM_ROW_CHK; c++) begin
      logic owner_ok;
      owner_ok = (owner_row_r[i_chk_row_bank[c]] == i_chk_row_row_path[c]);
      for (int p = 0; p < NUM_PHASES; p++) begin
        unique case (i_chk_row_kind[c])
          CMD_ACT:   o_chk_row_ok[c][p] = act_ok[p][i_chk_row_bank[c]];
          CMD_PRE:   o_chk_row_ok[c][p] = pre_ok[p][i_chk_row_bank[c]] && owner_ok;
          CMD_PREA:  o_chk_row_ok[c][p] = prea_ok[p];
          CMD_REFPB: o_chk_row_ok[c][p] = ref_ok[p][i_chk_row_bank[c]];
          CMD_MRS:   o_chk_row_ok[c][p] = mrs_ok[p];
          default:   o_chk_row_ok[c][p] = 1'b0;
        endcase
      end
    end
  end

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
    a_act_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(act_wait_r[b]) <= WAIT_MAX);
    a_pre_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(pre_wait_r[b]) <= WAIT_MAX);
    a_implied_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(implied_wait_r[b]) <= WAIT_MAX);
  end

  // Done flags against their counters
  localparam int BANK_FLAGS = 7;
  localparam int CHANNEL_FLAGS = 6 + NUM_GROUPS;

  logic [NUM_SLACK-1:0][    NUM_BANKS-1:0][BANK_FLAGS-1:0] bank_done_seen;
  logic [NUM_SLACK-1:0][    NUM_BANKS-1:0][BANK_FLAGS-1:0] bank_done_want;
  logic [NUM_SLACK-1:0][CHANNEL_FLAGS-1:0]                 channel_done_seen;
  logic [NUM_SLACK-1:0][CHANNEL_FLAGS-1:0]                 channel_done_want;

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
      for (int g = 0; g < NUM_GROUPS; g++) begin
        channel_done_seen[s][g] = ccd_done_r[g][s];
        channel_done_want[s][g] = wait_done(tck_t'(ccd_wait_r[g]), 2'(s));
      end
      channel_done_seen[s][CHANNEL_FLAGS-1:NUM_GROUPS] = {
        faw_done_r[s],
        rtw_done_r[s],
        wtr_done_r[s],
        rrefd_done_r[s],
        rd_bus_done_r[s],
        wr_bus_done_r[s]
      };
      channel_done_want[s][CHANNEL_FLAGS-1:NUM_GROUPS] = {
        wait_done(tck_t'(faw_wait_r[FAW_ACTS-1]), 2'(s)),
        wait_done(tck_t'(rtw_wait_r), 2'(s)),
        wait_done(tck_t'(wtr_wait_r), 2'(s)),
        wait_done(tck_t'(rrefd_wait_r), 2'(s)),
        wait_done(tck_t'(rd_bus_wait_r), 2'(s)),
        wait_done(tck_t'(wr_bus_wait_r), 2'(s))
      };
    end
  end

  a_bank_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bank_done_seen == bank_done_want);

  // Flags with the previous cycle's command, against the larger of its
  // load and the counter
  function automatic tck_t wait_now(tck_t value, logic load, tck_t interval);
    return (load && (interval > value)) ? interval : value;
  endfunction

  logic [NUM_SLACK-1:0][ NUM_BANKS-1:0][BANK_FLAGS-1:0] bank_now_seen;
  logic [NUM_SLACK-1:0][ NUM_BANKS-1:0][BANK_FLAGS-1:0] bank_now_want;
  logic [NUM_SLACK-1:0][           5:0]                 channel_now_seen;
  logic [NUM_SLACK-1:0][           5:0]                 channel_now_want;
  logic [NUM_SLACK-1:0][NUM_GROUPS-1:0]                 group_now_seen;
  logic [NUM_SLACK-1:0][NUM_GROUPS-1:0]                 group_now_want;

  always_comb begin
    logic col_write;
    logic act_any;
    logic ref_any;
    tck_t faw_oldest;
    col_write = col_valid_r && !col_read_r;
    act_any = row_valid_r && (row_kind_r == CMD_ACT);
    ref_any = row_valid_r && (row_kind_r == CMD_REFPB);
    faw_oldest = act_any ? tck_t'(faw_wait_r[FAW_ACTS-2]) : tck_t'(faw_wait_r[FAW_ACTS-1]);
    for (int s = 0; s < NUM_SLACK; s++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        bank_now_seen[s][b] = {
          act_done[b][s],
          pre_done[b][s],
          implied_done[b][s],
          rd_done[b][s],
          wr_done[b][s],
          rrd_done[b][s],
          ref_done[b][s]
        };
        bank_now_want[s][b] = {
          wait_done(wait_now(tck_t'(act_wait_r[b]), act_load[b], tck_t'(act_early[b])), 2'(s)),
          wait_done(wait_now(tck_t'(pre_wait_r[b]), pre_load[b], tck_t'(pre_early[b])), 2'(s)),
          wait_done(wait_now(tck_t'(implied_wait_r[b]), col_hit[b], tck_t'(implied_early)), 2'(s)),
          wait_done(wait_now(tck_t'(rd_wait_r[b]), act_hit_r[b], tck_t'(row_early.act_rd)), 2'(s)),
          wait_done(wait_now(tck_t'(wr_wait_r[b]), act_hit_r[b], tck_t'(row_early.act_wr)), 2'(s)),
          wait_done(wait_now(tck_t'(rrd_wait_r[b]), rrd_hit[b], tck_t'(rrd_early[b])), 2'(s)),
          wait_done(wait_now(ref_wait_r[b], ref_hit_r[b], row_early.ref_bank), 2'(s))
        };
      end
      channel_now_seen[s] = {
        faw_done[s], rtw_done[s], wtr_done[s], rrefd_done[s], rd_bus_done[s], wr_bus_done[s]
      };
      channel_now_want[s] = {
        wait_done(faw_oldest, 2'(s)),
        wait_done(
          wait_now(tck_t'(rtw_wait_r), col_valid_r && col_read_r, tck_t'(col_early.rd_wr)), 2'(s)
        ),
        wait_done(wait_now(tck_t'(wtr_wait_r), col_write, tck_t'(col_early.wr_rd)), 2'(s)),
        wait_done(wait_now(tck_t'(rrefd_wait_r), ref_any, tck_t'(row_early.ref_ref)), 2'(s)),
        wait_done(
          wait_now(
            tck_t'(rd_bus_wait_r),
            col_valid_r,
            col_read_r ? tck_t'(col_early.same_bus) : tck_t'(col_early.wr_bus_rd)
          ),
          2'(s)
        ),
        wait_done(
          wait_now(
            tck_t'(wr_bus_wait_r),
            col_valid_r && (!col_read_r || rd_beyond_window[col_phase_r]),
            col_read_r ? tck_t'(col_early.rd_bus_wr) : tck_t'(col_early.same_bus)
          ),
          2'(s)
        )
      };
      for (int g = 0; g < NUM_GROUPS; g++) begin
        group_now_seen[s][g] = ccd_done[g][s];
        group_now_want[s][g] =
            wait_done(wait_now(tck_t'(ccd_wait_r[g]), col_valid_r, tck_t'(ccd_early[g])), 2'(s));
      end
    end
  end

  a_bank_now :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bank_now_seen == bank_now_want);
  a_channel_now :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) channel_now_seen == channel_now_want);
  a_group_now :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) group_now_seen == group_now_want);
  a_channel_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) channel_done_seen == channel_done_want);

  // Channel counters in range
  a_wtr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(wtr_wait_r) <= WAIT_MAX);
  a_rd_bus_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(rd_bus_wait_r) <= BUS_MAX);
  a_wr_bus_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(wr_bus_wait_r) <= BUS_MAX);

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
  if (OFFER_CHECK) begin : g_offer_check
    for (genvar c = 0; c < NUM_COL_CHK; c++) begin : g_owner_col_offer
      a_owner_col_offer :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) (is_col_kind(
          i_chk_col_kind[c]
      ) && o_bank_open[i_chk_col_bank[c]]) |->
          (owner_row_r[i_chk_col_bank[c]] == i_chk_col_row_path[c]));
    end
    for (genvar c = 0; c < NUM_ROW_CHK; c++) begin : g_owner_row_offer
      a_owner_pre_offer :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ((i_chk_row_kind[c] == CMD_PRE) && o_bank_open[i_chk_row_bank[c]])
        |-> (owner_row_r[i_chk_row_bank[c]] == i_chk_row_row_path[c]));
    end
  end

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
