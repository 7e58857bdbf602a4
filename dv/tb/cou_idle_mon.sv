// =============================================================================
// cou_idle_mon.sv : cause of each idle data-bus cycle of a pseudo-channel
// =============================================================================

// Keeps its own command history in tCK from the granted commands and, in a
// cycle without a column command, finds for every bank with queued work the
// earliest time a column command could reach it and the rule that sets it.
// The bank that could go first gives the cause. A bank that could have taken
// a column command in this cycle is charged to the scheduler instead.

module cou_idle_mon
  import cou_pkg::*;
  import cou_idle_pkg::*;
#(
    parameter int PC = 0
) (
    input logic    i_clk,
    input logic    i_rst_n,
    input timing_t i_timing,

    // Commands granted this cycle
    input issued_cmd_t [NUM_PHASES-1:0] i_issued,

    // Column path offer and row path state
    input col_cmd_t i_col_cmd,
    input logic     i_col_grant,
    input logic     i_rg_seq_active,
    input logic     i_rg_col_valid,

    // Refresh
    input logic [NUM_BANKS-1:0] i_ref_block,

    // Column queues
    input logic    [RD_ENTRIES-1:0] i_rd_valid,
    input bank_t   [RD_ENTRIES-1:0] i_rd_bank,
    input row_t    [RD_ENTRIES-1:0] i_rd_row,
    input req_id_t [RD_ENTRIES-1:0] i_rd_src,
    input logic    [WR_ENTRIES-1:0] i_wr_valid,
    input bank_t   [WR_ENTRIES-1:0] i_wr_bank,
    input row_t    [WR_ENTRIES-1:0] i_wr_row,
    input req_id_t [WR_ENTRIES-1:0] i_wr_src
);

  localparam longint NEVER = -64'sd1000000;
  localparam longint FAR = 64'sd1000000000;

  // ===========================================================================
  // Command history in tCK
  // ===========================================================================
  longint now;
  bit     open       [NUM_BANKS];
  row_t   open_row   [NUM_BANKS];
  longint last_act   [NUM_BANKS];
  longint last_pre   [NUM_BANKS];
  longint last_rd    [NUM_BANKS];
  longint last_wr    [NUM_BANKS];
  longint last_ref   [NUM_BANKS];
  longint last_col_group[NUM_GROUPS];
  longint last_act_group[NUM_GROUPS];
  longint last_col;
  longint last_rd_any;
  longint last_wr_any;
  longint last_act_any;
  longint act_hist   [4];

  initial begin
    now = 0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      open[b]     = 1'b0;
      open_row[b] = '0;
      last_act[b] = NEVER;
      last_pre[b] = NEVER;
      last_rd[b]  = NEVER;
      last_wr[b]  = NEVER;
      last_ref[b] = NEVER;
    end
    for (int g = 0; g < NUM_GROUPS; g++) begin
      last_col_group[g] = NEVER;
      last_act_group[g] = NEVER;
    end
    for (int k = 0; k < 4; k++) act_hist[k] = NEVER;
    last_col     = NEVER;
    last_rd_any  = NEVER;
    last_wr_any  = NEVER;
    last_act_any = NEVER;
  end

  function automatic longint later(longint a, longint b);
    return (a > b) ? a : b;
  endfunction

  // Record the commands of one cycle, phase 0 first
  function automatic void record(longint cycle);
    for (int p = 0; p < NUM_PHASES; p++) begin
      longint t = 2 * cycle + p;
      bank_t  b = i_issued[p].bank;
      int     g = int'(bank_group(b));
      if (!i_issued[p].valid) continue;
      case (i_issued[p].kind)
        CMD_ACT: begin
          open[b]           = 1'b1;
          open_row[b]       = i_issued[p].row;
          last_act[b]       = t;
          last_act_group[g] = t;
          last_act_any      = t;
          act_hist          = '{act_hist[1], act_hist[2], act_hist[3], t};
        end
        CMD_PRE: begin
          open[b]     = 1'b0;
          last_pre[b] = t;
        end
        CMD_PREA: begin
          for (int k = 0; k < NUM_BANKS; k++) begin
            if (open[k]) last_pre[k] = t;
            open[k] = 1'b0;
          end
        end
        CMD_REFPB: last_ref[b] = t;
        CMD_RD, CMD_RDA: begin
          last_rd[b]        = t;
          last_rd_any       = t;
          last_col          = t;
          last_col_group[g] = t;
          if (i_issued[p].kind == CMD_RDA) begin
            open[b]     = 1'b0;
            last_pre[b] = later(t + i_timing.t_rtp, last_act[b] + i_timing.t_ras);
          end
        end
        CMD_WR, CMD_WRA: begin
          last_wr[b]        = t;
          last_wr_any       = t;
          last_col          = t;
          last_col_group[g] = t;
          if (i_issued[p].kind == CMD_WRA) begin
            open[b]     = 1'b0;
            last_pre[b] = later(t + i_timing.wl + 2 + i_timing.t_wr,
                                last_act[b] + i_timing.t_ras);
          end
        end
        default: ;
      endcase
    end
  endfunction

  // ===========================================================================
  // Earliest column command per bank
  // ===========================================================================
  // Rule that sets the earliest time, the later one winning a tie
  function automatic void bound(inout longint t, inout idle_e why, input longint rule,
                                input idle_e cause);
    if (rule >= t) begin
      t   = rule;
      why = cause;
    end
  endfunction

  // Earliest ACT to a closed bank
  function automatic void act_time(bank_t b, output longint t, output idle_e why);
    int g = int'(bank_group(b));
    t   = NEVER;
    why = IDLE_ACT_LATE;
    bound(t, why, last_pre[b] + i_timing.t_rp, IDLE_MISS_TRP);
    bound(t, why, last_act[b] + i_timing.t_rc, IDLE_ACT_TRC);
    bound(t, why, last_act_any + i_timing.t_rrds, IDLE_ACT_TRRD);
    bound(t, why, last_act_group[g] + i_timing.t_rrdl, IDLE_ACT_TRRD);
    bound(t, why, act_hist[0] + i_timing.t_faw, IDLE_ACT_TFAW);
    bound(t, why, last_ref[b] + i_timing.t_rfcpb, IDLE_REFRESH);
  endfunction

  // Earliest column command of one direction to an open bank
  function automatic void col_time(bank_t b, bit write, output longint t, output idle_e why);
    int g = int'(bank_group(b));
    t   = NEVER;
    why = IDLE_NO_OFFER;
    if (write) begin
      bound(t, why, last_act[b] + i_timing.t_rcdwr, IDLE_TRCD);
      bound(t, why, last_rd_any + i_timing.t_rtw, IDLE_TURN);
    end else begin
      bound(t, why, last_act[b] + i_timing.t_rcdrd, IDLE_TRCD);
      bound(t, why, last_wr_any + i_timing.wl + 2 + i_timing.t_wtr, IDLE_TURN);
    end
    bound(t, why, last_col + i_timing.t_ccds, IDLE_TCCDS);
    bound(t, why, last_col_group[g] + i_timing.t_ccdl, IDLE_TCCDL);
  endfunction

  // ===========================================================================
  // Cause of an idle cycle
  // ===========================================================================
  function automatic idle_e classify(longint cycle, output bit no_hit);
    bit     rd_work [NUM_BANKS];
    bit     wr_work [NUM_BANKS];
    bit     rd_hit  [NUM_BANKS];
    bit     wr_hit  [NUM_BANKS];
    bit     any_work = 1'b0;
    bit     ready    [NUM_BANKS];
    longint best     = FAR;
    idle_e  best_why = IDLE_REFRESH;
    longint t_now    = 2 * cycle + 1;

    no_hit = 1'b1;
    if (i_rg_seq_active || i_rg_col_valid) return IDLE_ROW_PATH;

    for (int b = 0; b < NUM_BANKS; b++) begin
      rd_work[b] = 1'b0;
      wr_work[b] = 1'b0;
      rd_hit[b]  = 1'b0;
      wr_hit[b]  = 1'b0;
      ready[b]   = 1'b0;
    end
    for (int e = 0; e < RD_ENTRIES; e++) begin
      if (!i_rd_valid[e]) continue;
      rd_work[i_rd_bank[e]] = 1'b1;
      if (open[i_rd_bank[e]] && (open_row[i_rd_bank[e]] == i_rd_row[e])) rd_hit[i_rd_bank[e]] = 1'b1;
    end
    for (int j = 0; j < WR_ENTRIES; j++) begin
      if (!i_wr_valid[j]) continue;
      wr_work[i_wr_bank[j]] = 1'b1;
      if (open[i_wr_bank[j]] && (open_row[i_wr_bank[j]] == i_wr_row[j])) wr_hit[i_wr_bank[j]] = 1'b1;
    end

    for (int b = 0; b < NUM_BANKS; b++) begin
      longint t;
      idle_e  why;
      any_work |= rd_work[b] || wr_work[b];
      if (!(rd_work[b] || wr_work[b])) continue;
      if (rd_hit[b] || wr_hit[b]) no_hit = 1'b0;

      if (i_ref_block[b]) begin
        t   = FAR - 1;
        why = IDLE_REFRESH;
      end else if (rd_hit[b] || wr_hit[b]) begin
        longint tw;
        idle_e  ww;
        t = FAR;
        if (rd_hit[b]) col_time(bank_t'(b), 1'b0, t, why);
        if (wr_hit[b]) begin
          col_time(bank_t'(b), 1'b1, tw, ww);
          if (!rd_hit[b] || (tw < t)) begin
            t   = tw;
            why = ww;
          end
        end
        ready[b] = (t <= t_now);
      end else if (open[b]) begin
        longint t_pre = NEVER;
        t_pre = later(t_pre, last_act[b] + i_timing.t_ras);
        t_pre = later(t_pre, last_rd[b] + i_timing.t_rtp);
        t_pre = later(t_pre, last_wr[b] + i_timing.wl + 2 + i_timing.t_wr);
        why   = (t_pre <= t_now) ? IDLE_MISS_PRE_LATE : IDLE_MISS_PRE_WAIT;
        t     = later(t_pre, t_now) + i_timing.t_rp + i_timing.t_rcdrd;
      end else begin
        act_time(bank_t'(b), t, why);
        if (t <= t_now) why = IDLE_ACT_LATE;
        t = later(t, t_now) + i_timing.t_rcdrd;
      end

      if (t < best) begin
        best     = t;
        best_why = why;
      end
    end

    if (!any_work) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (space_wait[p][PC]) return IDLE_RETURN_FULL;
      end
      return IDLE_QUEUE_EMPTY;
    end

    // A bank could have taken a column command now
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (!ready[b]) continue;
      if (!i_col_cmd.valid) return IDLE_NO_OFFER;
      if (!ready[i_col_cmd.bank]) return IDLE_OFFER_HELD;
      return IDLE_REFUSED;
    end
    return best_why;
  endfunction

  // ===========================================================================
  // Counting
  // ===========================================================================
  // Sampled on the rising edge, so every input holds the value of the cycle
  // that has just ended
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      now <= 0;
    end else begin
      bit col_now;
      bit act_now;
      col_now = 1'b0;
      act_now = 1'b0;
      for (int p = 0; p < NUM_PHASES; p++) begin
        col_now |= i_issued[p].valid && is_col_kind(i_issued[p].kind);
        act_now |= i_issued[p].valid && (i_issued[p].kind == CMD_ACT);
      end

      if (enabled) begin
        int queued[NUM_REQS];
        bit starved;
        starved = 1'b0;
        for (int r = 0; r < NUM_REQS; r++) queued[r] = 0;
        for (int e = 0; e < RD_ENTRIES; e++) if (i_rd_valid[e]) queued[i_rd_src[e]]++;
        for (int j = 0; j < WR_ENTRIES; j++) if (i_wr_valid[j]) queued[i_wr_src[j]]++;
        for (int r = 0; r < NUM_REQS; r++) queued_sum[PC][r] += queued[r];
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (space_wait[p][PC]) begin
            space_cycles[PC][p]++;
            if (queued[p] == 0) starved = 1'b1;
          end
        end

        cycles[PC]++;
        if (act_now) acts[PC]++;
        if (col_now) begin
          bursts[PC]++;
        end else begin
          bit    no_hit;
          idle_e cause;
          cause = classify(now, no_hit);
          idle[PC][cause]++;
          if (no_hit && (cause != IDLE_QUEUE_EMPTY) && (cause != IDLE_RETURN_FULL)) begin
            idle_no_hit[PC]++;
          end
          if (starved) idle_starved[PC]++;
        end
      end

      record(now);
      now <= now + 1;
    end
  end

endmodule
