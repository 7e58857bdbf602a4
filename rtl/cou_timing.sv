// =============================================================================
// cou_timing.sv : bank state and interval tracker of one pseudo-channel
// =============================================================================

module cou_timing
  import cou_pkg::*;
(
    input logic    i_clk,
    input logic    i_rst_n,
    input timing_t i_timing,

    // Commands granted this cycle, at the PHY next cycle
    input issued_cmd_t [NUM_PHASES-1:0] i_issued,

    // Bank state and readiness, possibly one cycle old
    output logic [ NUM_BANKS-1:0]                o_bank_open,
    output row_t [ NUM_BANKS-1:0]                o_bank_row,
    output logic [NUM_PHASES-1:0][NUM_BANKS-1:0] o_ready_act,
    output logic [NUM_PHASES-1:0][NUM_BANKS-1:0] o_ready_pre,
    output logic [NUM_PHASES-1:0][NUM_BANKS-1:0] o_ready_rd,
    output logic [NUM_PHASES-1:0][NUM_BANKS-1:0] o_ready_wr,

    // Exact check of the arbiter's candidates against current state
    input  cmd_e                   i_chk_col_kind,
    input  bank_t                  i_chk_col_bank,
    input  cmd_e                   i_chk_row_kind,
    input  bank_t                  i_chk_row_bank,
    output logic  [NUM_PHASES-1:0] o_chk_col_ok,
    output logic  [NUM_PHASES-1:0] o_chk_row_ok
);

  // ===========================================================================
  // Widths, states and helpers
  // ===========================================================================
  // Every wait counter holds the tCK still to run from phase 0 of the current
  // grant cycle. A command in phase p passes a counter when it is at most p,
  // and the same counter at most p + 2 means phase p of the next cycle.
  localparam int CYCLE_TCK = NUM_PHASES;
  localparam int NUM_SLACK = 2 * NUM_PHASES;
  localparam int FAW_ACTS = 4;
  localparam int WAIT_W = SHORT_T_W + 2;
  localparam int SUM_W = TIMING_W + 1;
  localparam int SHORT_MAX = (1 << SHORT_T_W) - 1;
  localparam int WAIT_MAX = 3 * SHORT_MAX + 1;
  localparam int BUS_MAX = SHORT_MAX + 1;

  // Write slots blocked by earlier read bursts, in tCK from phase 0 of the
  // next cycle. 128 covers RL - WL for every RL that RD_LAT can cover, and a
  // read whose window lies beyond it blocks writes until its burst ends.
  localparam int BUS_WINDOW = 128;

  typedef logic [SHORT_T_W-1:0] short_wait_t;
  typedef logic [WAIT_W-1:0] wait_t;
  typedef logic [SUM_W-1:0] sum_t;
  typedef logic [BUS_WINDOW-1:0] bus_window_t;

  typedef enum logic [1:0] {
    BANK_CLOSED  = 2'd0,
    BANK_OPEN    = 2'd1,
    BANK_REFRESH = 2'd2
  } bank_state_e;

  // Counter loads for a command in one phase, each already reduced by the
  // cycle that passes before the counter is next read
  typedef struct packed {
    wait_t       act_act;
    wait_t       pre_act;
    short_wait_t act_pre;
    short_wait_t act_rd;
    short_wait_t act_wr;
    short_wait_t rrd_other;
    short_wait_t rrd_group;
    short_wait_t faw;
    short_wait_t ref_ref;
    tck_t        ref_bank;
  } row_load_t;

  typedef struct packed {
    wait_t       rda_act;
    wait_t       wra_act;
    wait_t       rd_pre;
    wait_t       wr_pre;
    short_wait_t ccd_other;
    short_wait_t ccd_group;
    short_wait_t rd_wr;
    wait_t       wr_rd;
    wait_t       rd_bus_wr;
    wait_t       wr_bus_rd;
    wait_t       same_bus;
  } col_load_t;

  function automatic sum_t larger(sum_t first, sum_t second);
    return (first > second) ? first : second;
  endfunction

  // Load for an interval starting in the given phase: interval + phase - 2,
  // saturating at zero
  function automatic sum_t phase_load(sum_t interval, logic phase);
    sum_t offset;
    offset = interval + sum_t'(phase);
    return (offset > sum_t'(CYCLE_TCK)) ? offset - sum_t'(CYCLE_TCK) : '0;
  endfunction

  // Load for the data-bus gap between bursts of different latency,
  // first_lat + 2 - second_lat + phase - 2, saturating at zero
  function automatic sum_t bus_load(short_tck_t first_lat, short_tck_t second_lat, logic phase);
    sum_t ahead;
    ahead = sum_t'(first_lat) + sum_t'(phase);
    return (ahead > sum_t'(second_lat)) ? ahead - sum_t'(second_lat) : '0;
  endfunction

  // One cycle of draining, then the larger of that and a new load
  function automatic tck_t wait_next(tck_t value, logic load, tck_t interval);
    tck_t drained;
    drained = (value > tck_t'(CYCLE_TCK)) ? value - tck_t'(CYCLE_TCK) : '0;
    return (load && (interval > drained)) ? interval : drained;
  endfunction

  function automatic logic wait_done(tck_t value, logic [1:0] slack);
    return value <= tck_t'(slack);
  endfunction

  // ===========================================================================
  // Signals
  // ===========================================================================
  // Load tables
  row_load_t   [NUM_PHASES-1:0]                row_load_r;
  row_load_t   [NUM_PHASES-1:0]                row_load_nxt;
  col_load_t   [NUM_PHASES-1:0]                col_load_r;
  col_load_t   [NUM_PHASES-1:0]                col_load_nxt;

  // Per bank
  bank_state_e [ NUM_BANKS-1:0]                state_r;
  bank_state_e [ NUM_BANKS-1:0]                state_nxt;
  row_t        [ NUM_BANKS-1:0]                row_r;
  row_t        [ NUM_BANKS-1:0]                row_nxt;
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

  // Per bank group
  short_wait_t [NUM_GROUPS-1:0]                ccd_wait_r;
  short_wait_t [NUM_GROUPS-1:0]                ccd_wait_nxt;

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

  // Issued commands
  logic                                        row_valid;
  logic                                        row_phase;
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
  // The sums are registered, so a timing write reaches the counters one
  // cycle later. Software changes timings only while no traffic runs.
  always_comb begin
    sum_t write_recovery;
    sum_t write_to_read;
    sum_t act_to_act;
    sum_t rda_to_act;
    sum_t wra_to_act;
    sum_t rrd_group;
    sum_t ccd_group;

    write_recovery = sum_t'(i_timing.wl) + sum_t'(2) + sum_t'(i_timing.t_wr);
    write_to_read  = sum_t'(i_timing.wl) + sum_t'(2) + sum_t'(i_timing.t_wtr);
    act_to_act     = larger(sum_t'(i_timing.t_rc), sum_t'(i_timing.t_ras) + sum_t'(i_timing.t_rp));
    rda_to_act     = sum_t'(i_timing.t_rtp) + sum_t'(i_timing.t_rp);
    wra_to_act     = write_recovery + sum_t'(i_timing.t_rp);
    rrd_group      = larger(sum_t'(i_timing.t_rrds), sum_t'(i_timing.t_rrdl));
    ccd_group      = larger(sum_t'(i_timing.t_ccds), sum_t'(i_timing.t_ccdl));

    for (int p = 0; p < NUM_PHASES; p++) begin
      // Row-class commands
      row_load_nxt[p].act_act   = wait_t'(phase_load(act_to_act, 1'(p)));
      row_load_nxt[p].pre_act   = wait_t'(phase_load(sum_t'(i_timing.t_rp), 1'(p)));
      row_load_nxt[p].act_pre   = short_wait_t'(phase_load(sum_t'(i_timing.t_ras), 1'(p)));
      row_load_nxt[p].act_rd    = short_wait_t'(phase_load(sum_t'(i_timing.t_rcdrd), 1'(p)));
      row_load_nxt[p].act_wr    = short_wait_t'(phase_load(sum_t'(i_timing.t_rcdwr), 1'(p)));
      row_load_nxt[p].rrd_other = short_wait_t'(phase_load(sum_t'(i_timing.t_rrds), 1'(p)));
      row_load_nxt[p].rrd_group = short_wait_t'(phase_load(rrd_group, 1'(p)));
      row_load_nxt[p].faw       = short_wait_t'(phase_load(sum_t'(i_timing.t_faw), 1'(p)));
      row_load_nxt[p].ref_ref   = short_wait_t'(phase_load(sum_t'(i_timing.t_rrefd), 1'(p)));
      row_load_nxt[p].ref_bank  = tck_t'(phase_load(sum_t'(i_timing.t_rfcpb), 1'(p)));

      // Column commands
      col_load_nxt[p].rda_act   = wait_t'(phase_load(rda_to_act, 1'(p)));
      col_load_nxt[p].wra_act   = wait_t'(phase_load(wra_to_act, 1'(p)));
      col_load_nxt[p].rd_pre    = wait_t'(phase_load(sum_t'(i_timing.t_rtp), 1'(p)));
      col_load_nxt[p].wr_pre    = wait_t'(phase_load(write_recovery, 1'(p)));
      col_load_nxt[p].ccd_other = short_wait_t'(phase_load(sum_t'(i_timing.t_ccds), 1'(p)));
      col_load_nxt[p].ccd_group = short_wait_t'(phase_load(ccd_group, 1'(p)));
      col_load_nxt[p].rd_wr     = short_wait_t'(phase_load(sum_t'(i_timing.t_rtw), 1'(p)));
      col_load_nxt[p].wr_rd     = wait_t'(phase_load(write_to_read, 1'(p)));

      // Data bus
      col_load_nxt[p].rd_bus_wr = wait_t'(bus_load(i_timing.rl, i_timing.wl, 1'(p)));
      col_load_nxt[p].wr_bus_rd = wait_t'(bus_load(i_timing.wl, i_timing.rl, 1'(p)));
      col_load_nxt[p].same_bus  = wait_t'(p);
    end
  end

  // Row-sequence spacing, refresh interval and read latency belong to the
  // row generator, refresh engine and read path.
  logic unused_timing;
  assign unused_timing = ^{i_timing.t_r2rs, i_timing.t_w2ws, i_timing.t_refipb, i_timing.rd_lat};

  // The table follows the timing registers in reset too, so it holds the
  // reset defaults from the first cycle after any reset.
  always_ff @(posedge i_clk) begin
    row_load_r <= row_load_nxt;
    col_load_r <= col_load_nxt;
  end

  // ===========================================================================
  // Issued command decode
  // ===========================================================================
  always_comb begin
    row_valid = 1'b0;
    row_phase = 1'b0;
    row_kind  = CMD_NOP;
    row_bank  = '0;
    row_addr  = '0;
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
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      act_wait_nxt[b] = wait_t'(wait_next(tck_t'(act_wait_r[b]), act_hit[b] || pre_hit[b] ||
                                          prea_hit, tck_t'(act_value[b])));
      implied_wait_nxt[b] = wait_t'(wait_next(
        tck_t'(implied_wait_r[b]),
        rd_hit[b] || wr_hit[b],
        col_read ? tck_t'(col_load.rda_act) : tck_t'(col_load.wra_act)
      ));
      pre_wait_nxt[b] = wait_t'(wait_next(tck_t'(pre_wait_r[b]), act_hit[b] || rd_hit[b] ||
                                          wr_hit[b], tck_t'(pre_value[b])));
      rd_wait_nxt[b] =
          short_wait_t'(wait_next(tck_t'(rd_wait_r[b]), act_hit[b], tck_t'(row_load.act_rd)));
      wr_wait_nxt[b] =
          short_wait_t'(wait_next(tck_t'(wr_wait_r[b]), act_hit[b], tck_t'(row_load.act_wr)));
      rrd_wait_nxt[b] =
          short_wait_t'(wait_next(tck_t'(rrd_wait_r[b]), rrd_hit[b], tck_t'(rrd_value[b])));
      ref_wait_nxt[b] = wait_next(ref_wait_r[b], ref_hit[b], row_load.ref_bank);
    end
  end

  // Bank state
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      state_nxt[b] = state_r[b];
      row_nxt[b]   = row_r[b];
      if (act_hit[b]) begin
        state_nxt[b] = BANK_OPEN;
        row_nxt[b]   = row_addr;
      end else if (pre_hit[b] || prea_hit || auto_pre[b]) begin
        state_nxt[b] = BANK_CLOSED;
      end else if (ref_hit[b] || (state_r[b] == BANK_REFRESH)) begin
        state_nxt[b] = (ref_wait_nxt[b] != '0) ? BANK_REFRESH : BANK_CLOSED;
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

    act_any = row_valid && (row_kind == CMD_ACT);
    ref_any = row_valid && (row_kind == CMD_REFPB);

    // Column to column
    for (int g = 0; g < NUM_GROUPS; g++) begin
      ccd_wait_nxt[g] =
          short_wait_t'(wait_next(tck_t'(ccd_wait_r[g]), col_valid, tck_t'(ccd_value[g])));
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

    // Turnarounds and refresh spacing
    rtw_wait_nxt =
        short_wait_t'(wait_next(tck_t'(rtw_wait_r), col_valid && col_read, tck_t'(col_load.rd_wr)));
    wtr_wait_nxt =
        wait_t'(wait_next(tck_t'(wtr_wait_r), col_valid && !col_read, tck_t'(col_load.wr_rd)));
    rrefd_wait_nxt =
        short_wait_t'(wait_next(tck_t'(rrefd_wait_r), ref_any, tck_t'(row_load.ref_ref)));

    // Data bus, reads. A read burst always lands after every earlier burst,
    // because WR to RD already spaces it past the write burst.
    rd_bus_wait_nxt = wait_t'(wait_next(
      tck_t'(rd_bus_wait_r),
      col_valid,
      col_read ? tck_t'(col_load.same_bus) : tck_t'(col_load.wr_bus_rd)
    ));

    // Data bus, writes. A write burst can fit ahead of an earlier read burst
    // when RL > WL + tRTW + 1, so each read blocks only the three write slots
    // whose bursts would overlap its own. A read whose slots lie beyond the
    // map blocks every write until its burst ends instead.
    wr_bus_wait_nxt = wait_t'(wait_next(
      tck_t'(wr_bus_wait_r),
      col_valid && (!col_read || rd_beyond_window[col_phase]),
      col_read ? tck_t'(col_load.rd_bus_wr) : tck_t'(col_load.same_bus)
    ));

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
    end else begin
      state_r        <= state_nxt;
      row_r          <= row_nxt;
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
      wr_bus_free[s] = wait_done(tck_t'(wr_bus_wait_r), 2'(s)) && !wr_block_r[s];
      for (int b = 0; b < NUM_BANKS; b++) begin
        bank_idle[s][b] = !o_bank_open[b] && wait_done(tck_t'(act_wait_r[b]), 2'(s)) &&
            wait_done(tck_t'(implied_wait_r[b]), 2'(s)) && wait_done(ref_wait_r[b], 2'(s));
        act_ok[s][b] = bank_idle[s][b] && wait_done(tck_t'(rrd_wait_r[b]), 2'(s)) &&
            wait_done(tck_t'(faw_wait_r[FAW_ACTS-1]), 2'(s));
        pre_ok[s][b] = o_bank_open[b] && wait_done(tck_t'(pre_wait_r[b]), 2'(s));
        rd_ok[s][b] = o_bank_open[b] && wait_done(tck_t'(rd_wait_r[b]), 2'(s)) &&
            wait_done(tck_t'(ccd_wait_r[bank_group(bank_t'(b))]), 2'(s)) &&
            wait_done(tck_t'(wtr_wait_r), 2'(s)) && wait_done(tck_t'(rd_bus_wait_r), 2'(s));
        wr_ok[s][b] = o_bank_open[b] && wait_done(tck_t'(wr_wait_r[b]), 2'(s)) &&
            wait_done(tck_t'(ccd_wait_r[bank_group(bank_t'(b))]), 2'(s)) &&
            wait_done(tck_t'(rtw_wait_r), 2'(s)) && wr_bus_free[s];
      end
    end
  end

  // PREA checks the precharge conditions of every bank. A closed bank has
  // met them unless an RDA or WRA closed it, and then PREA must not come
  // ahead of the implied precharge either.
  always_comb begin
    for (int p = 0; p < NUM_PHASES; p++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        ref_ok[p][b] = bank_idle[p][b] && wait_done(tck_t'(rrefd_wait_r), 2'(p));
        prea_bank_ok[p][b] = wait_done(tck_t'(pre_wait_r[b]), 2'(p)) &&
            wait_done(ref_wait_r[b], 2'(p));
      end
      prea_ok[p] = &prea_bank_ok[p];
      mrs_ok[p]  = &bank_idle[p];
    end
  end

  // ===========================================================================
  // Exact check
  // ===========================================================================
  always_comb begin
    for (int p = 0; p < NUM_PHASES; p++) begin
      unique case (i_chk_col_kind)
        CMD_RD, CMD_RDA: o_chk_col_ok[p] = rd_ok[p][i_chk_col_bank];
        CMD_WR, CMD_WRA: o_chk_col_ok[p] = wr_ok[p][i_chk_col_bank];
        default:         o_chk_col_ok[p] = 1'b0;
      endcase

      unique case (i_chk_row_kind)
        CMD_ACT:   o_chk_row_ok[p] = act_ok[p][i_chk_row_bank];
        CMD_PRE:   o_chk_row_ok[p] = pre_ok[p][i_chk_row_bank];
        CMD_PREA:  o_chk_row_ok[p] = prea_ok[p];
        CMD_REFPB: o_chk_row_ok[p] = ref_ok[p][i_chk_row_bank];
        CMD_MRS:   o_chk_row_ok[p] = mrs_ok[p];
        default:   o_chk_row_ok[p] = 1'b0;
      endcase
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
      o_bank_open[b] = (state_r[b] == BANK_OPEN);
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

  // Channel counters in range
  a_wtr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(wtr_wait_r) <= WAIT_MAX);
  a_rd_bus_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(rd_bus_wait_r) <= BUS_MAX);
  a_wr_bus_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(wr_bus_wait_r) <= BUS_MAX);
  // ---------------------------------------------------------------------------
  // Interval reference
  // ---------------------------------------------------------------------------
  // An independent check of every interval in absolute tCK. Each command
  // stores the earliest time of the commands it delays. A deadline takes the
  // smaller of this and last cycle's register, so a timing write is accepted
  // either way in the cycle it lands.
  localparam int REF_TIME_W = 40;
  localparam int REF_START = 1 << 20;
  localparam int BUS_SPAN = 2 * SHORT_MAX + 8;

  typedef logic [REF_TIME_W-1:0] ref_time_t;

  function automatic ref_time_t ref_max(ref_time_t first, ref_time_t second);
    return (first > second) ? first : second;
  endfunction

  function automatic ref_time_t ref_min(ref_time_t first, ref_time_t second);
    return (first < second) ? first : second;
  endfunction

  timing_t                    ref_timing_r;
  ref_time_t                  ref_cycle_r;
  logic      [ NUM_BANKS-1:0] ref_open_r;
  ref_time_t [ NUM_BANKS-1:0] ref_act_at_r;
  ref_time_t [ NUM_BANKS-1:0] ref_rd_at_r;
  ref_time_t [ NUM_BANKS-1:0] ref_wr_at_r;
  ref_time_t [ NUM_BANKS-1:0] ref_pre_at_r;
  ref_time_t [ NUM_BANKS-1:0] ref_any_at_r;
  ref_time_t [NUM_GROUPS-1:0] ref_group_act_at_r;
  bank_t     [NUM_GROUPS-1:0] ref_group_act_bank_r;
  ref_time_t [NUM_GROUPS-1:0] ref_group_col_at_r;
  ref_time_t                  ref_act_any_at_r;
  bank_t                      ref_act_bank_r;
  ref_time_t [  FAW_ACTS-1:0] ref_faw_at_r;
  ref_time_t                  ref_col_at_r;
  ref_time_t                  ref_rtw_at_r;
  ref_time_t                  ref_wtr_at_r;
  ref_time_t                  ref_rrefd_at_r;
  logic      [  BUS_SPAN-1:0] ref_bus_r;

  logic      [ NUM_BANKS-1:0] ref_open_nxt;
  ref_time_t [ NUM_BANKS-1:0] ref_act_at_nxt;
  ref_time_t [ NUM_BANKS-1:0] ref_rd_at_nxt;
  ref_time_t [ NUM_BANKS-1:0] ref_wr_at_nxt;
  ref_time_t [ NUM_BANKS-1:0] ref_pre_at_nxt;
  ref_time_t [ NUM_BANKS-1:0] ref_any_at_nxt;
  ref_time_t [NUM_GROUPS-1:0] ref_group_act_at_nxt;
  bank_t     [NUM_GROUPS-1:0] ref_group_act_bank_nxt;
  ref_time_t [NUM_GROUPS-1:0] ref_group_col_at_nxt;
  ref_time_t                  ref_act_any_at_nxt;
  bank_t                      ref_act_bank_nxt;
  ref_time_t [  FAW_ACTS-1:0] ref_faw_at_nxt;
  ref_time_t                  ref_col_at_nxt;
  ref_time_t                  ref_rtw_at_nxt;
  ref_time_t                  ref_wtr_at_nxt;
  ref_time_t                  ref_rrefd_at_nxt;
  logic      [  BUS_SPAN-1:0] ref_bus_nxt;

  // Violations per phase
  logic      [NUM_PHASES-1:0] bad_state;
  logic      [NUM_PHASES-1:0] bad_rcd;
  logic      [NUM_PHASES-1:0] bad_pre;
  logic      [NUM_PHASES-1:0] bad_act;
  logic      [NUM_PHASES-1:0] bad_rfc;
  logic      [NUM_PHASES-1:0] bad_rrd;
  logic      [NUM_PHASES-1:0] bad_faw;
  logic      [NUM_PHASES-1:0] bad_ccd;
  logic      [NUM_PHASES-1:0] bad_rtw;
  logic      [NUM_PHASES-1:0] bad_wtr;
  logic      [NUM_PHASES-1:0] bad_rrefd;
  logic      [NUM_PHASES-1:0] bad_bus;

  always_comb begin
    ref_time_t ts;
    ref_time_t t_rrds;
    ref_time_t t_rrdl;
    ref_time_t t_ccds;
    ref_time_t t_ccdl;
    ref_time_t t_rc;
    ref_time_t t_rcdrd;
    ref_time_t t_rcdwr;
    ref_time_t t_ras;
    ref_time_t t_rp;
    ref_time_t t_rtp;
    ref_time_t t_write_rec;
    ref_time_t t_write_rd;
    ref_time_t t_rfcpb;
    ref_time_t t_rrefd;
    ref_time_t t_faw;
    ref_time_t t_rtw;
    bank_t     bank;
    group_t    group;
    logic      read;
    int        start;

    t_rrds = ref_min(ref_time_t'(i_timing.t_rrds), ref_time_t'(ref_timing_r.t_rrds));
    t_rrdl = ref_min(ref_time_t'(i_timing.t_rrdl), ref_time_t'(ref_timing_r.t_rrdl));
    t_ccds = ref_min(ref_time_t'(i_timing.t_ccds), ref_time_t'(ref_timing_r.t_ccds));
    t_ccdl = ref_min(ref_time_t'(i_timing.t_ccdl), ref_time_t'(ref_timing_r.t_ccdl));
    t_rc = ref_min(ref_time_t'(i_timing.t_rc), ref_time_t'(ref_timing_r.t_rc));
    t_rcdrd = ref_min(ref_time_t'(i_timing.t_rcdrd), ref_time_t'(ref_timing_r.t_rcdrd));
    t_rcdwr = ref_min(ref_time_t'(i_timing.t_rcdwr), ref_time_t'(ref_timing_r.t_rcdwr));
    t_ras = ref_min(ref_time_t'(i_timing.t_ras), ref_time_t'(ref_timing_r.t_ras));
    t_rp = ref_min(ref_time_t'(i_timing.t_rp), ref_time_t'(ref_timing_r.t_rp));
    t_rtp = ref_min(ref_time_t'(i_timing.t_rtp), ref_time_t'(ref_timing_r.t_rtp));
    t_write_rec = ref_min(
      ref_time_t'(i_timing.wl) + ref_time_t'(i_timing.t_wr),
      ref_time_t'(ref_timing_r.wl) + ref_time_t'(ref_timing_r.t_wr)
    ) + ref_time_t'(2);
    t_write_rd = ref_min(
      ref_time_t'(i_timing.wl) + ref_time_t'(i_timing.t_wtr),
      ref_time_t'(ref_timing_r.wl) + ref_time_t'(ref_timing_r.t_wtr)
    ) + ref_time_t'(2);
    t_rfcpb = ref_min(ref_time_t'(i_timing.t_rfcpb), ref_time_t'(ref_timing_r.t_rfcpb));
    t_rrefd = ref_min(ref_time_t'(i_timing.t_rrefd), ref_time_t'(ref_timing_r.t_rrefd));
    t_faw = ref_min(ref_time_t'(i_timing.t_faw), ref_time_t'(ref_timing_r.t_faw));
    t_rtw = ref_min(ref_time_t'(i_timing.t_rtw), ref_time_t'(ref_timing_r.t_rtw));

    ref_open_nxt = ref_open_r;
    ref_act_at_nxt = ref_act_at_r;
    ref_rd_at_nxt = ref_rd_at_r;
    ref_wr_at_nxt = ref_wr_at_r;
    ref_pre_at_nxt = ref_pre_at_r;
    ref_any_at_nxt = ref_any_at_r;
    ref_group_act_at_nxt = ref_group_act_at_r;
    ref_group_act_bank_nxt = ref_group_act_bank_r;
    ref_group_col_at_nxt = ref_group_col_at_r;
    ref_act_any_at_nxt = ref_act_any_at_r;
    ref_act_bank_nxt = ref_act_bank_r;
    ref_faw_at_nxt = ref_faw_at_r;
    ref_col_at_nxt = ref_col_at_r;
    ref_rtw_at_nxt = ref_rtw_at_r;
    ref_wtr_at_nxt = ref_wtr_at_r;
    ref_rrefd_at_nxt = ref_rrefd_at_r;
    ref_bus_nxt = ref_bus_r;
    start = 0;
    bad_state = '0;
    bad_rcd = '0;
    bad_pre = '0;
    bad_act = '0;
    bad_rfc = '0;
    bad_rrd = '0;
    bad_faw = '0;
    bad_ccd = '0;
    bad_rtw = '0;
    bad_wtr = '0;
    bad_rrefd = '0;
    bad_bus = '0;

    // Phases in time order, so phase 1 sees the command of phase 0
    for (int p = 0; p < NUM_PHASES; p++) begin
      ts    = (ref_cycle_r << 1) + ref_time_t'(p);
      bank  = i_issued[p].bank;
      group = bank_group(bank);
      read  = (i_issued[p].kind == CMD_RD) || (i_issued[p].kind == CMD_RDA);

      if (i_issued[p].valid) begin
        unique case (i_issued[p].kind)
          CMD_ACT: begin
            bad_state[p] = ref_open_nxt[bank];
            bad_act[p] = ts < ref_act_at_nxt[bank];
            bad_rfc[p] = ts < ref_any_at_nxt[bank];
            bad_rrd[p]   = ((ref_group_act_bank_nxt[group] != bank)
                            && (ts < ref_group_act_at_nxt[group]))
                        || ((ref_act_bank_nxt != bank) && (ts < ref_act_any_at_nxt));
            bad_faw[p] = ts < ref_faw_at_nxt[FAW_ACTS-1];

            ref_open_nxt[bank] = 1'b1;
            ref_rd_at_nxt[bank] = ts + t_rcdrd;
            ref_wr_at_nxt[bank] = ts + t_rcdwr;
            ref_pre_at_nxt[bank] = ts + t_ras;
            ref_act_at_nxt[bank] = ref_max(ref_act_at_nxt[bank], ts + t_rc);
            ref_group_act_at_nxt[group] = ts + t_rrdl;
            ref_group_act_bank_nxt[group] = bank;
            ref_act_any_at_nxt = ts + t_rrds;
            ref_act_bank_nxt = bank;
            ref_faw_at_nxt = {ref_faw_at_nxt[FAW_ACTS-2:0], ts + t_faw};
          end
          CMD_PRE: begin
            bad_state[p] = !ref_open_nxt[bank];
            bad_pre[p] = ts < ref_pre_at_nxt[bank];
            bad_rfc[p] = ts < ref_any_at_nxt[bank];

            ref_open_nxt[bank] = 1'b0;
            ref_act_at_nxt[bank] = ref_max(ref_act_at_nxt[bank], ts + t_rp);
          end
          CMD_PREA: begin
            // A bank closed by RDA or WRA counts until its implied precharge
            for (int b = 0; b < NUM_BANKS; b++) begin
              bad_rfc[p] = bad_rfc[p] || (ts < ref_any_at_nxt[b]);
              bad_pre[p] = bad_pre[p] || (ts < ref_pre_at_nxt[b]);
              if (ref_open_nxt[b]) begin
                ref_open_nxt[b]   = 1'b0;
                ref_act_at_nxt[b] = ref_max(ref_act_at_nxt[b], ts + t_rp);
              end
            end
          end
          CMD_REFPB: begin
            bad_state[p]         = ref_open_nxt[bank];
            bad_act[p]           = ts < ref_act_at_nxt[bank];
            bad_rfc[p]           = ts < ref_any_at_nxt[bank];
            bad_rrefd[p]         = ts < ref_rrefd_at_nxt;

            ref_any_at_nxt[bank] = ts + t_rfcpb;
            ref_rrefd_at_nxt     = ts + t_rrefd;
          end
          CMD_MRS: begin
            for (int b = 0; b < NUM_BANKS; b++) begin
              bad_state[p] = bad_state[p] || ref_open_nxt[b];
              bad_act[p]   = bad_act[p] || (ts < ref_act_at_nxt[b]);
              bad_rfc[p]   = bad_rfc[p] || (ts < ref_any_at_nxt[b]);
            end
          end
          CMD_RD, CMD_RDA, CMD_WR, CMD_WRA: begin
            bad_state[p] = !ref_open_nxt[bank];
            bad_rcd[p] = ts < (read ? ref_rd_at_nxt[bank] : ref_wr_at_nxt[bank]);
            bad_rfc[p] = ts < ref_any_at_nxt[bank];
            bad_ccd[p] = (ts < ref_group_col_at_nxt[group]) || (ts < ref_col_at_nxt);
            bad_wtr[p] = read && (ts < ref_wtr_at_nxt);
            bad_rtw[p] = !read && (ts < ref_rtw_at_nxt);

            // Data bus slots [ts + latency, ts + latency + 2)
            start = p + int'(read ? 32'(i_timing.rl) : 32'(i_timing.wl));
            bad_bus[p] = ref_bus_nxt[start] || ref_bus_nxt[start+1];
            ref_bus_nxt[start] = 1'b1;
            ref_bus_nxt[start+1] = 1'b1;

            ref_group_col_at_nxt[group] = ts + t_ccdl;
            ref_col_at_nxt = ts + t_ccds;
            if (read) begin
              ref_pre_at_nxt[bank] = ref_max(ref_pre_at_nxt[bank], ts + t_rtp);
              ref_rtw_at_nxt       = ref_max(ref_rtw_at_nxt, ts + t_rtw);
            end else begin
              ref_pre_at_nxt[bank] = ref_max(ref_pre_at_nxt[bank], ts + t_write_rec);
              ref_wtr_at_nxt       = ref_max(ref_wtr_at_nxt, ts + t_write_rd);
            end

            // Auto-precharge at the earliest legal precharge time
            if ((i_issued[p].kind == CMD_RDA) || (i_issued[p].kind == CMD_WRA)) begin
              ref_open_nxt[bank]   = 1'b0;
              ref_act_at_nxt[bank] = ref_max(ref_act_at_nxt[bank], ref_pre_at_nxt[bank] + t_rp);
            end
          end
          default: begin
            bad_state[p] = 1'b1;
          end
        endcase
      end
    end

    ref_bus_nxt = ref_bus_nxt >> NUM_PHASES;
  end

  logic unused_ref_timing;
  assign unused_ref_timing = ^{
    ref_timing_r.t_r2rs, ref_timing_r.t_w2ws, ref_timing_r.t_refipb, ref_timing_r.rl, ref_timing_r.rd_lat
  };

  always_ff @(posedge i_clk) begin
    ref_timing_r <= i_timing;
    if (!i_rst_n) begin
      ref_cycle_r          <= ref_time_t'(REF_START);
      ref_open_r           <= '0;
      ref_act_at_r         <= '0;
      ref_rd_at_r          <= '0;
      ref_wr_at_r          <= '0;
      ref_pre_at_r         <= '0;
      ref_any_at_r         <= '0;
      ref_group_act_at_r   <= '0;
      ref_group_act_bank_r <= '0;
      ref_group_col_at_r   <= '0;
      ref_act_any_at_r     <= '0;
      ref_act_bank_r       <= '0;
      ref_faw_at_r         <= '0;
      ref_col_at_r         <= '0;
      ref_rtw_at_r         <= '0;
      ref_wtr_at_r         <= '0;
      ref_rrefd_at_r       <= '0;
      ref_bus_r            <= '0;
    end else begin
      ref_cycle_r          <= ref_cycle_r + ref_time_t'(1);
      ref_open_r           <= ref_open_nxt;
      ref_act_at_r         <= ref_act_at_nxt;
      ref_rd_at_r          <= ref_rd_at_nxt;
      ref_wr_at_r          <= ref_wr_at_nxt;
      ref_pre_at_r         <= ref_pre_at_nxt;
      ref_any_at_r         <= ref_any_at_nxt;
      ref_group_act_at_r   <= ref_group_act_at_nxt;
      ref_group_act_bank_r <= ref_group_act_bank_nxt;
      ref_group_col_at_r   <= ref_group_col_at_nxt;
      ref_act_any_at_r     <= ref_act_any_at_nxt;
      ref_act_bank_r       <= ref_act_bank_nxt;
      ref_faw_at_r         <= ref_faw_at_nxt;
      ref_col_at_r         <= ref_col_at_nxt;
      ref_rtw_at_r         <= ref_rtw_at_nxt;
      ref_wtr_at_r         <= ref_wtr_at_nxt;
      ref_rrefd_at_r       <= ref_rrefd_at_nxt;
      ref_bus_r            <= ref_bus_nxt;
    end
  end

  // Every issued command meets every interval
  a_ref_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bad_state == '0);
  a_ref_rcd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bad_rcd == '0);
  a_ref_pre :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bad_pre == '0);
  a_ref_act :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bad_act == '0);
  a_ref_rfc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bad_rfc == '0);
  a_ref_rrd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bad_rrd == '0);
  a_ref_faw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bad_faw == '0);
  a_ref_ccd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bad_ccd == '0);
  a_ref_rtw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bad_rtw == '0);
  a_ref_wtr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bad_wtr == '0);
  a_ref_rrefd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bad_rrefd == '0);
  a_ref_bus :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bad_bus == '0);
  a_ref_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ref_open_r == o_bank_open);
`endif

endmodule
