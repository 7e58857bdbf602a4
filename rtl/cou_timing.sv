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
  // Load tables
  row_load_t   [NUM_PHASES-1:0]                row_load_r;
  col_load_t   [NUM_PHASES-1:0]                col_load_r;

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

  // Issued commands
  logic                                        row_valid;
  logic                                        row_phase;
  logic                                        row_path;
  cmd_e                                        row_kind;
  bank_t                                       row_bank;
  row_t                                        row_addr;
  logic                                        col_valid;
  logic                                        col_phase;
  cmd_e                                        col_kind;
  bank_t                                       col_bank;
  logic                                        col_read;
  logic                                        col_auto_pre;
  row_load_t                                   row_load;
  col_load_t                                   col_load;

  // Per-bank events and loads
  logic        [ NUM_BANKS-1:0]                act_hit;
  logic        [ NUM_BANKS-1:0]                pre_hit;
  logic                                        prea_hit;
  logic        [ NUM_BANKS-1:0]                ref_hit;
  logic        [ NUM_BANKS-1:0]                rd_hit;
  logic        [ NUM_BANKS-1:0]                wr_hit;
  logic        [ NUM_BANKS-1:0]                auto_pre;
  logic        [ NUM_BANKS-1:0]                rrd_hit;
  logic        [ NUM_BANKS-1:0]                act_load;
  logic        [ NUM_BANKS-1:0]                pre_load;
  logic        [ NUM_BANKS-1:0]                col_hit;
  wait_t                                       implied_value;
  wait_t       [ NUM_BANKS-1:0]                act_value;
  wait_t       [ NUM_BANKS-1:0]                pre_value;
  short_wait_t [ NUM_BANKS-1:0]                rrd_value;
  short_wait_t [NUM_GROUPS-1:0]                ccd_value;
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
      .o_col_load(col_load_r)
  );

  // ===========================================================================
  // Issued command decode
  // ===========================================================================
  always_comb begin
    row_valid = 1'b0;
    row_phase = 1'b0;
    row_kind  = CMD_NOP;
    row_bank  = '0;
    row_addr  = '0;
    row_path  = 1'b0;
    col_valid = 1'b0;
    col_phase = 1'b0;
    col_kind  = CMD_NOP;
    col_bank  = '0;

    for (int p = 0; p < NUM_PHASES; p++) begin
      if (i_issued[p].valid && is_row_kind(i_issued[p].kind)) begin
        row_valid = 1'b1;
        row_phase = 1'(p);
        row_kind  = i_issued[p].kind;
        row_bank  = i_issued[p].bank;
        row_addr  = i_issued[p].row;
        row_path  = i_issued_row_path[p];
      end
      if (i_issued[p].valid && is_col_kind(i_issued[p].kind)) begin
        col_valid = 1'b1;
        col_phase = 1'(p);
        col_kind  = i_issued[p].kind;
        col_bank  = i_issued[p].bank;
      end
    end
  end

  assign col_read     = (col_kind == CMD_RD) || (col_kind == CMD_RDA);
  assign col_auto_pre = (col_kind == CMD_RDA) || (col_kind == CMD_WRA);
  assign row_load     = row_load_r[row_phase];
  assign col_load     = col_load_r[col_phase];

  // ===========================================================================
  // Per-bank state and counters
  // ===========================================================================
  // A row-class and a column command never meet on one bank in a cycle, and
  // PREA never shares a cycle with a column command, so each bank takes at
  // most one load per counter.
  assign prea_hit     = row_valid && (row_kind == CMD_PREA);

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      act_hit[b]  = row_valid && (row_kind == CMD_ACT) && (row_bank == bank_t'(b));
      pre_hit[b]  = row_valid && (row_kind == CMD_PRE) && (row_bank == bank_t'(b));
      ref_hit[b]  = row_valid && (row_kind == CMD_REFPB) && (row_bank == bank_t'(b));
      rd_hit[b]   = col_valid && col_read && (col_bank == bank_t'(b));
      wr_hit[b]   = col_valid && !col_read && (col_bank == bank_t'(b));
      auto_pre[b] = col_valid && col_auto_pre && (col_bank == bank_t'(b));
      rrd_hit[b]  = row_valid && (row_kind == CMD_ACT) && (row_bank != bank_t'(b));
    end
  end

  // Load values per bank
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (act_hit[b]) begin
        act_value[b] = row_load.act_act;
      end else begin
        act_value[b] = row_load.pre_act;
      end

      if (act_hit[b]) begin
        pre_value[b] = wait_t'(row_load.act_pre);
      end else if (col_read) begin
        pre_value[b] = col_load.rd_pre;
      end else begin
        pre_value[b] = col_load.wr_pre;
      end

      if (bank_group(row_bank) == bank_group(bank_t'(b))) begin
        rrd_value[b] = row_load.rrd_group;
      end else begin
        rrd_value[b] = row_load.rrd_other;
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
  assign implied_value = col_read ? col_load.rda_act : col_load.wra_act;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      act_load[b] = act_hit[b] || pre_hit[b] || prea_hit;
      pre_load[b] = act_hit[b] || rd_hit[b] || wr_hit[b];
      col_hit[b]  = rd_hit[b] || wr_hit[b];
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
          short_wait_t'(wait_next(tck_t'(rd_wait_r[b]), act_hit[b], tck_t'(row_load.act_rd)));
      rd_done_nxt[b] = done_next(tck_t'(rd_wait_r[b]), act_hit[b], tck_t'(row_load.act_rd));
      wr_wait_nxt[b] =
          short_wait_t'(wait_next(tck_t'(wr_wait_r[b]), act_hit[b], tck_t'(row_load.act_wr)));
      wr_done_nxt[b] = done_next(tck_t'(wr_wait_r[b]), act_hit[b], tck_t'(row_load.act_wr));
      rrd_wait_nxt[b] =
          short_wait_t'(wait_next(tck_t'(rrd_wait_r[b]), rrd_hit[b], tck_t'(rrd_value[b])));
      rrd_done_nxt[b] = done_next(tck_t'(rrd_wait_r[b]), rrd_hit[b], tck_t'(rrd_value[b]));
      ref_wait_nxt[b] = wait_next(ref_wait_r[b], ref_hit[b], row_load.ref_bank);
      ref_done_nxt[b] = done_next(ref_wait_r[b], ref_hit[b], row_load.ref_bank);
    end
  end

  // Bank state
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      state_nxt[b]     = state_r[b];
      row_nxt[b]       = row_r[b];
      owner_row_nxt[b] = owner_row_r[b];
      if (act_hit[b]) begin
        state_nxt[b]     = BANK_OPEN;
        row_nxt[b]       = row_addr;
        owner_row_nxt[b] = row_path;
      end else if (pre_hit[b] || prea_hit || auto_pre[b]) begin
        state_nxt[b] = BANK_CLOSED;
      end else if (ref_hit[b] || (state_r[b] == BANK_REFRESH)) begin
        state_nxt[b] = ref_done_nxt[b][0] ? BANK_CLOSED : BANK_REFRESH;
      end
    end
  end

  // ===========================================================================
  // Per-group and channel counters
  // ===========================================================================
  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (bank_group(col_bank) == group_t'(g)) begin
        ccd_value[g] = col_load.ccd_group;
      end else begin
        ccd_value[g] = col_load.ccd_other;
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

    act_any = row_valid && (row_kind == CMD_ACT);
    ref_any = row_valid && (row_kind == CMD_REFPB);

    // Column to column
    for (int g = 0; g < NUM_GROUPS; g++) begin
      ccd_wait_nxt[g] =
          short_wait_t'(wait_next(tck_t'(ccd_wait_r[g]), col_valid, tck_t'(ccd_value[g])));
      ccd_done_nxt[g] = done_next(tck_t'(ccd_wait_r[g]), col_valid, tck_t'(ccd_value[g]));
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

    // Turnarounds and refresh spacing
    rtw_wait_nxt =
        short_wait_t'(wait_next(tck_t'(rtw_wait_r), col_valid && col_read, tck_t'(col_load.rd_wr)));
    rtw_done_nxt = done_next(tck_t'(rtw_wait_r), col_valid && col_read, tck_t'(col_load.rd_wr));
    wtr_wait_nxt =
        wait_t'(wait_next(tck_t'(wtr_wait_r), col_valid && !col_read, tck_t'(col_load.wr_rd)));
    wtr_done_nxt = done_next(tck_t'(wtr_wait_r), col_valid && !col_read, tck_t'(col_load.wr_rd));
    rrefd_wait_nxt =
        short_wait_t'(wait_next(tck_t'(rrefd_wait_r), ref_any, tck_t'(row_load.ref_ref)));
    rrefd_done_nxt = done_next(tck_t'(rrefd_wait_r), ref_any, tck_t'(row_load.ref_ref));

    // Data bus, reads. A read burst always lands after every earlier burst,
    // because WR to RD already spaces it past the write burst.
    rd_bus_load = col_valid;
    rd_bus_value = col_read ? tck_t'(col_load.same_bus) : tck_t'(col_load.wr_bus_rd);
    rd_bus_wait_nxt = wait_t'(wait_next(tck_t'(rd_bus_wait_r), rd_bus_load, rd_bus_value));
    rd_bus_done_nxt = done_next(tck_t'(rd_bus_wait_r), rd_bus_load, rd_bus_value);

    // Data bus, writes. A write burst can fit ahead of an earlier read burst
    // when RL > WL + tRTW + 1, so each read blocks only the three write slots
    // whose bursts would overlap its own. A read whose slots lie beyond the
    // map blocks every write until its burst ends instead.
    wr_bus_load = col_valid && (!col_read || rd_beyond_window[col_phase]);
    wr_bus_value = col_read ? tck_t'(col_load.rd_bus_wr) : tck_t'(col_load.same_bus);
    wr_bus_wait_nxt = wait_t'(wait_next(tck_t'(wr_bus_wait_r), wr_bus_load, wr_bus_value));
    wr_bus_done_nxt = done_next(tck_t'(wr_bus_wait_r), wr_bus_load, wr_bus_value);

    // A read marks at once only the slots read in the next cycle, and the
    // rest one cycle later from read_issued_r. This keeps the wide update off
    // the command decode.
    wr_block_nxt = wr_block_r >> CYCLE_TCK;
    if (col_valid && col_read) begin
      wr_block_nxt[NUM_SLACK-1:0] = wr_block_nxt[NUM_SLACK-1:0]
                                  | rd_block_wr[col_phase][NUM_SLACK-1:0];
    end
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (read_issued_r[p]) begin
        wr_block_nxt = wr_block_nxt | (rd_block_wr[p] >> CYCLE_TCK);
      end
    end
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

  // ===========================================================================
  // State registers
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= {NUM_BANKS{BANK_CLOSED}};
      row_r          <= '0;
      owner_row_r    <= '0;
      act_wait_r     <= '0;
      pre_wait_r     <= '0;
      implied_wait_r <= '0;
      rd_wait_r      <= '0;
      wr_wait_r      <= '0;
      rrd_wait_r     <= '0;
      ref_wait_r     <= '0;
      ccd_wait_r     <= '0;
      faw_wait_r     <= '0;
      rtw_wait_r     <= '0;
      wtr_wait_r     <= '0;
      rrefd_wait_r   <= '0;
      rd_bus_wait_r  <= '0;
      wr_bus_wait_r  <= '0;
      wr_block_r     <= '0;
      read_issued_r  <= '0;
      act_done_r     <= '1;
      pre_done_r     <= '1;
      implied_done_r <= '1;
      rd_done_r      <= '1;
      wr_done_r      <= '1;
      rrd_done_r     <= '1;
      ref_done_r     <= '1;
      ccd_done_r     <= '1;
      faw_done_r     <= '1;
      rtw_done_r     <= '1;
      wtr_done_r     <= '1;
      rrefd_done_r   <= '1;
      rd_bus_done_r  <= '1;
      wr_bus_done_r  <= '1;
    end else begin
      state_r        <= state_nxt;
      row_r          <= row_nxt;
      owner_row_r    <= owner_row_nxt;
      act_wait_r     <= act_wait_nxt;
      pre_wait_r     <= pre_wait_nxt;
      implied_wait_r <= implied_wait_nxt;
      rd_wait_r      <= rd_wait_nxt;
      wr_wait_r      <= wr_wait_nxt;
      rrd_wait_r     <= rrd_wait_nxt;
      ref_wait_r     <= ref_wait_nxt;
      ccd_wait_r     <= ccd_wait_nxt;
      faw_wait_r     <= faw_wait_nxt;
      rtw_wait_r     <= rtw_wait_nxt;
      wtr_wait_r     <= wtr_wait_nxt;
      rrefd_wait_r   <= rrefd_wait_nxt;
      rd_bus_wait_r  <= rd_bus_wait_nxt;
      wr_bus_wait_r  <= wr_bus_wait_nxt;
      wr_block_r     <= wr_block_nxt;
      act_done_r     <= act_done_nxt;
      pre_done_r     <= pre_done_nxt;
      implied_done_r <= implied_done_nxt;
      rd_done_r      <= rd_done_nxt;
      wr_done_r      <= wr_done_nxt;
      rrd_done_r     <= rrd_done_nxt;
      ref_done_r     <= ref_done_nxt;
      ccd_done_r     <= ccd_done_nxt;
      faw_done_r     <= faw_done_nxt;
      rtw_done_r     <= rtw_done_nxt;
      wtr_done_r     <= wtr_done_nxt;
      rrefd_done_r   <= rrefd_done_nxt;
      rd_bus_done_r  <= rd_bus_done_nxt;
      wr_bus_done_r  <= wr_bus_done_nxt;
      for (int p = 0; p < NUM_PHASES; p++) begin
        read_issued_r[p] <= i_issued[p].valid
                         && ((i_issued[p].kind == CMD_RD) || (i_issued[p].kind == CMD_RDA));
      end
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
      wr_bus_free[s] = wr_bus_done_r[s] && !wr_block_r[s];
      for (int b = 0; b < NUM_BANKS; b++) begin
        bank_idle[s][b] = !o_bank_open[b] && act_done_r[b][s] && implied_done_r[b][s] &&
            ref_done_r[b][s];
        act_ok[s][b] = bank_idle[s][b] && rrd_done_r[b][s] && faw_done_r[s];
        pre_ok[s][b] = o_bank_open[b] && pre_done_r[b][s];
        rd_ok[s][b] = o_bank_open[b] && rd_done_r[b][s] && ccd_done_r[bank_group(bank_t'(b))][s] &&
            wtr_done_r[s] && rd_bus_done_r[s];
        wr_ok[s][b] = o_bank_open[b] && wr_done_r[b][s] && ccd_done_r[bank_group(bank_t'(b))][s] &&
            rtw_done_r[s] && wr_bus_free[s];
      end
    end
  end

  // PREA checks the precharge conditions of every bank. A closed bank has
  // met them unless an RDA or WRA closed it, and then PREA must not come
  // ahead of the implied precharge either.
  always_comb begin
    for (int p = 0; p < NUM_PHASES; p++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        ref_ok[p][b] = bank_idle[p][b] && rrefd_done_r[p];
        prea_bank_ok[p][b] = pre_done_r[b][p] && ref_done_r[b][p];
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
    (row_valid && col_valid) |-> (row_bank != col_bank));
  a_no_prea_mrs_with_col :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (row_valid && col_valid) |-> !(row_kind inside {CMD_PREA, CMD_MRS}));

  // Bank state against counters
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_check
    a_state_legal :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r[b] inside {BANK_CLOSED, BANK_OPEN, BANK_REFRESH});
    a_refresh_counts :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r[b] == BANK_REFRESH) == (ref_wait_r[b] != '0));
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
