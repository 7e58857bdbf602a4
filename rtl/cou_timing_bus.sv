// =============================================================================
// cou_timing_bus.sv : group, turnaround and data-bus counters
// =============================================================================

module cou_timing_bus
  import cou_pkg::*;
  import cou_timing_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Load tables by phase, the previous cycle's loads in full, and its
    // loads as they stood at the grant
    input col_load_t [NUM_PHASES-1:0] i_col_load_now,
    input col_over_t [NUM_PHASES-1:0] i_col_over_now,
    input row_load_t                  i_row_load,
    input col_load_t                  i_col_load,
    input row_load_t                  i_row_early,
    input col_load_t                  i_col_early,
    input row_over_t                  i_row_over,

    // Commands granted this cycle, and the write slots of the next cycle
    // that a read in each phase blocks
    input logic                         i_col_valid_nxt,
    input logic                         i_col_phase_nxt,
    input logic                         i_col_read_nxt,
    input bank_t                        i_col_bank_nxt,
    input logic                         i_row_valid_nxt,
    input cmd_e                         i_row_kind_nxt,
    input row_over_t                    i_row_over_nxt,
    input logic        [NUM_PHASES-1:0] i_read_issued_nxt,
    input slack_done_t [NUM_PHASES-1:0] i_rd_block_next,

    // Previous cycle's commands
    input logic                   i_row_valid,
    input cmd_e                   i_row_kind,
    input logic                   i_col_valid,
    input logic                   i_col_phase,
    input bank_t                  i_col_bank,
    input logic                   i_col_read,
    input logic  [NUM_PHASES-1:0] i_read_issued,

    // Counter at most each slack, the previous cycle's command counted
    output slack_done_t [NUM_GROUPS-1:0] o_ccd_done,
    output slack_done_t                  o_faw_done,
    output slack_done_t                  o_rtw_done,
    output slack_done_t                  o_wtr_done,
    output slack_done_t                  o_rrefd_done,
    output slack_done_t                  o_rd_bus_done,
    output slack_done_t                  o_wr_bus_free,

    // The same flags as they will stand next cycle
    output slack_done_t [NUM_GROUPS-1:0] o_ccd_done_next,
    output slack_done_t                  o_faw_done_next,
    output slack_done_t                  o_rtw_done_next,
    output slack_done_t                  o_wtr_done_next,
    output slack_done_t                  o_rrefd_done_next,
    output slack_done_t                  o_rd_bus_done_next,
    output slack_done_t                  o_wr_bus_free_next
);

  // ===========================================================================
  // Signals
  // ===========================================================================
  // Per bank group
  short_wait_t [NUM_GROUPS-1:0] ccd_wait_r;
  short_wait_t [NUM_GROUPS-1:0] ccd_wait_nxt;
  slack_done_t [NUM_GROUPS-1:0] ccd_done_r;
  slack_done_t [NUM_GROUPS-1:0] ccd_done_nxt;
  short_wait_t [NUM_GROUPS-1:0] ccd_value;
  short_wait_t [NUM_GROUPS-1:0] ccd_early;
  slack_done_t [NUM_GROUPS-1:0] ccd_over;

  // Per pseudo-channel
  short_wait_t [  FAW_ACTS-1:0] faw_wait_r;
  short_wait_t [  FAW_ACTS-1:0] faw_wait_nxt;
  short_wait_t                  rtw_wait_r;
  short_wait_t                  rtw_wait_nxt;
  wait_t                        wtr_wait_r;
  wait_t                        wtr_wait_nxt;
  short_wait_t                  rrefd_wait_r;
  short_wait_t                  rrefd_wait_nxt;
  wait_t                        rd_bus_wait_r;
  wait_t                        rd_bus_wait_nxt;
  wait_t                        wr_bus_wait_r;
  wait_t                        wr_bus_wait_nxt;
  bus_window_t                  wr_block_r;
  bus_window_t                  wr_block_nxt;
  bus_window_t                  wr_block_now;
  slack_done_t                  faw_done_r;
  slack_done_t                  faw_done_nxt;
  slack_done_t                  faw_next_done_r;
  slack_done_t                  faw_next_done_nxt;
  slack_done_t                  rtw_done_r;
  slack_done_t                  rtw_done_nxt;
  slack_done_t                  wtr_done_r;
  slack_done_t                  wtr_done_nxt;
  slack_done_t                  rrefd_done_r;
  slack_done_t                  rrefd_done_nxt;
  slack_done_t                  rd_bus_done_r;
  slack_done_t                  rd_bus_done_nxt;
  slack_done_t                  wr_bus_done_r;
  slack_done_t                  wr_bus_done_nxt;
  slack_done_t                  wr_bus_done;

  // Slacks of the previous cycle's column loads
  slack_done_t                  ccd_group_over_r;
  slack_done_t                  ccd_group_over_nxt;
  slack_done_t                  ccd_other_over_r;
  slack_done_t                  ccd_other_over_nxt;
  slack_done_t                  rtw_held_r;
  slack_done_t                  rtw_held_nxt;
  slack_done_t                  wtr_held_r;
  slack_done_t                  wtr_held_nxt;
  slack_done_t                  rd_bus_held_r;
  slack_done_t                  rd_bus_held_nxt;
  slack_done_t                  wr_bus_held_r;
  slack_done_t                  wr_bus_held_nxt;

  // Write slots blocked by a read, per phase
  bus_window_t [NUM_PHASES-1:0] rd_block_wr;
  logic        [NUM_PHASES-1:0] rd_beyond_window;

  col_over_t                    col_pick;

  // Next cycle
  logic                         act_any_next;
  logic                         ref_any_next;
  slack_done_t                  wr_block_next;

  // Each part of the tracker reads only its own fields of the shared tables.
  // An ACT reaches the four-activate window only once it is counted, because
  // the window is checked on its fourth-newest entry, so the early faw load
  // is never read.
  logic                         unused_fields;
  assign unused_fields = ^{i_row_load, i_col_load, i_row_early, i_col_early, i_row_over, i_row_over_nxt, col_pick};

  // ===========================================================================
  // Group counters
  // ===========================================================================
  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (bank_group(i_col_bank) == group_t'(g)) begin
        ccd_value[g] = i_col_load.ccd_group;
        ccd_early[g] = i_col_early.ccd_group;
        ccd_over[g]  = ccd_group_over_r;
      end else begin
        ccd_value[g] = i_col_load.ccd_other;
        ccd_early[g] = i_col_early.ccd_other;
        ccd_over[g]  = ccd_other_over_r;
      end
    end
  end

  // ===========================================================================
  // Channel counters
  // ===========================================================================
  always_comb begin
    logic                act_any;
    logic                ref_any;
    tck_t [FAW_ACTS-1:0] faw_shift;
    logic                rd_bus_load;
    tck_t                rd_bus_value;
    logic                wr_bus_load;
    tck_t                wr_bus_value;

    act_any = i_row_valid && (i_row_kind == CMD_ACT);
    ref_any = i_row_valid && (i_row_kind == CMD_REFPB);

    // Column to column
    for (int g = 0; g < NUM_GROUPS; g++) begin
      ccd_wait_nxt[g] =
          short_wait_t'(wait_next(tck_t'(ccd_wait_r[g]), i_col_valid, tck_t'(ccd_value[g])));
      ccd_done_nxt[g] = done_next(tck_t'(ccd_wait_r[g]), i_col_valid, tck_t'(ccd_value[g]));
      o_ccd_done[g] = ccd_done_r[g] & ~load_held(i_col_valid, ccd_over[g]);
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
      faw_wait_nxt[0] = i_row_load.faw;
    end
    faw_done_nxt = done_next(faw_shift[FAW_ACTS-1], 1'b0, '0);
    faw_next_done_nxt = done_next(faw_shift[FAW_ACTS-2], 1'b0, '0);

    // An ACT of the previous cycle is not yet in the window, so the oldest of
    // the four is the one next to it.
    o_faw_done = act_any ? faw_next_done_r : faw_done_r;

    // Turnarounds and refresh spacing
    rtw_wait_nxt = short_wait_t
        '(wait_next(tck_t'(rtw_wait_r), i_col_valid && i_col_read, tck_t'(i_col_load.rd_wr)));
    rtw_done_nxt =
        done_next(tck_t'(rtw_wait_r), i_col_valid && i_col_read, tck_t'(i_col_load.rd_wr));
    wtr_wait_nxt = wait_t
        '(wait_next(tck_t'(wtr_wait_r), i_col_valid && !i_col_read, tck_t'(i_col_load.wr_rd)));
    wtr_done_nxt =
        done_next(tck_t'(wtr_wait_r), i_col_valid && !i_col_read, tck_t'(i_col_load.wr_rd));
    rrefd_wait_nxt =
        short_wait_t'(wait_next(tck_t'(rrefd_wait_r), ref_any, tck_t'(i_row_load.ref_ref)));
    rrefd_done_nxt = done_next(tck_t'(rrefd_wait_r), ref_any, tck_t'(i_row_load.ref_ref));
    o_rtw_done = rtw_done_r & ~rtw_held_r;
    o_wtr_done = wtr_done_r & ~wtr_held_r;
    o_rrefd_done = rrefd_done_r & ~load_held(ref_any, i_row_over.ref_ref);

    // Data bus, reads. A read burst always lands after every earlier burst,
    // because WR to RD already spaces it past the write burst.
    rd_bus_load = i_col_valid;
    rd_bus_value = i_col_read ? tck_t'(i_col_load.same_bus) : tck_t'(i_col_load.wr_bus_rd);
    rd_bus_wait_nxt = wait_t'(wait_next(tck_t'(rd_bus_wait_r), rd_bus_load, rd_bus_value));
    rd_bus_done_nxt = done_next(tck_t'(rd_bus_wait_r), rd_bus_load, rd_bus_value);
    o_rd_bus_done = rd_bus_done_r & ~rd_bus_held_r;

    // Data bus, writes. A write burst can fit ahead of an earlier read burst
    // when RL > WL + tRTW + 1, so each read blocks only the three write slots
    // whose bursts would overlap its own. A read whose slots lie beyond the
    // map blocks every write until its burst ends instead.
    wr_bus_load = i_col_valid && (!i_col_read || rd_beyond_window[i_col_phase]);
    wr_bus_value = i_col_read ? tck_t'(i_col_load.rd_bus_wr) : tck_t'(i_col_load.same_bus);
    wr_bus_wait_nxt = wait_t'(wait_next(tck_t'(wr_bus_wait_r), wr_bus_load, wr_bus_value));
    wr_bus_done_nxt = done_next(tck_t'(wr_bus_wait_r), wr_bus_load, wr_bus_value);
    wr_bus_done = wr_bus_done_r & ~wr_bus_held_r;

    // Write slots blocked by the reads up to the previous cycle
    wr_block_now = wr_block_r;
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (i_read_issued[p]) begin
        wr_block_now = wr_block_now | rd_block_wr[p];
      end
    end
    wr_block_nxt = wr_block_now >> CYCLE_TCK;
  end

  always_comb begin
    for (int s = 0; s < NUM_SLACK; s++) begin
      o_wr_bus_free[s] = wr_bus_done[s] && !wr_block_now[s];
    end
  end

  // Write slots of the next cycle onward that a read in phase p blocks,
  // [lead - 3, lead - 1] with lead = RL - WL + p
  always_comb begin
    for (int p = 0; p < NUM_PHASES; p++) begin
      logic [BUS_WINDOW+2:0] lead_hot;
      for (int j = 0; j < BUS_WINDOW + 3; j++) begin
        lead_hot[j] = (i_col_load_now[p].rd_bus_wr == wait_t'(j));
      end
      for (int k = 0; k < BUS_WINDOW; k++) begin
        rd_block_wr[p][k] = |lead_hot[k+1+:3];
      end
      rd_beyond_window[p] = (i_col_load_now[p].rd_bus_wr > wait_t'(BUS_WINDOW));
    end
  end

  // ===========================================================================
  // Slacks of the granted column command
  // ===========================================================================
  // Picked by phase and kind before the register, which keeps those selects
  // and their fan-out off the check.
  assign col_pick = i_col_over_now[i_col_phase_nxt];

  always_comb begin
    ccd_group_over_nxt = col_pick.ccd_group;
    ccd_other_over_nxt = col_pick.ccd_other;
    rtw_held_nxt = load_held(i_col_valid_nxt && i_col_read_nxt, col_pick.rd_wr);
    wtr_held_nxt = load_held(i_col_valid_nxt && !i_col_read_nxt, col_pick.wr_rd);
    rd_bus_held_nxt =
        load_held(i_col_valid_nxt, i_col_read_nxt ? col_pick.same_bus : col_pick.wr_bus_rd);
    wr_bus_held_nxt = load_held(
      i_col_valid_nxt && (!i_col_read_nxt || rd_beyond_window[i_col_phase_nxt]),
      i_col_read_nxt ? col_pick.rd_bus_wr : col_pick.same_bus
    );
  end

  // Like the load tables these follow the timing registers and need no reset
  always_ff @(posedge i_clk) begin
    ccd_group_over_r <= ccd_group_over_nxt;
    ccd_other_over_r <= ccd_other_over_nxt;
  end

  // ===========================================================================
  // Flags of the next cycle with this cycle's command counted
  // ===========================================================================
  assign act_any_next = i_row_valid_nxt && (i_row_kind_nxt == CMD_ACT);
  assign ref_any_next = i_row_valid_nxt && (i_row_kind_nxt == CMD_REFPB);

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (bank_group(i_col_bank_nxt) == group_t'(g)) begin
        o_ccd_done_next[g] = ccd_done_nxt[g] & ~load_held(i_col_valid_nxt, ccd_group_over_nxt);
      end else begin
        o_ccd_done_next[g] = ccd_done_nxt[g] & ~load_held(i_col_valid_nxt, ccd_other_over_nxt);
      end
    end

    o_faw_done_next = act_any_next ? faw_next_done_nxt : faw_done_nxt;
    o_rtw_done_next = rtw_done_nxt & ~rtw_held_nxt;
    o_wtr_done_next = wtr_done_nxt & ~wtr_held_nxt;
    o_rrefd_done_next = rrefd_done_nxt & ~load_held(ref_any_next, i_row_over_nxt.ref_ref);
    o_rd_bus_done_next = rd_bus_done_nxt & ~rd_bus_held_nxt;

    for (int s = 0; s < NUM_SLACK; s++) begin
      wr_block_next[s] = wr_block_nxt[s];
      for (int p = 0; p < NUM_PHASES; p++) begin
        wr_block_next[s] = wr_block_next[s] || (i_read_issued_nxt[p] && i_rd_block_next[p][s]);
      end
    end
    o_wr_bus_free_next = wr_bus_done_nxt & ~wr_bus_held_nxt & ~wr_block_next;
  end

  // ===========================================================================
  // Registers
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ccd_wait_r      <= '0;
      faw_wait_r      <= '0;
      rtw_wait_r      <= '0;
      wtr_wait_r      <= '0;
      rrefd_wait_r    <= '0;
      rd_bus_wait_r   <= '0;
      wr_bus_wait_r   <= '0;
      wr_block_r      <= '0;
      rtw_held_r      <= '0;
      wtr_held_r      <= '0;
      rd_bus_held_r   <= '0;
      wr_bus_held_r   <= '0;
      ccd_done_r      <= '1;
      faw_done_r      <= '1;
      faw_next_done_r <= '1;
      rtw_done_r      <= '1;
      wtr_done_r      <= '1;
      rrefd_done_r    <= '1;
      rd_bus_done_r   <= '1;
      wr_bus_done_r   <= '1;
    end else begin
      ccd_wait_r      <= ccd_wait_nxt;
      faw_wait_r      <= faw_wait_nxt;
      rtw_wait_r      <= rtw_wait_nxt;
      wtr_wait_r      <= wtr_wait_nxt;
      rrefd_wait_r    <= rrefd_wait_nxt;
      rd_bus_wait_r   <= rd_bus_wait_nxt;
      wr_bus_wait_r   <= wr_bus_wait_nxt;
      wr_block_r      <= wr_block_nxt;
      rtw_held_r      <= rtw_held_nxt;
      wtr_held_r      <= wtr_held_nxt;
      rd_bus_held_r   <= rd_bus_held_nxt;
      wr_bus_held_r   <= wr_bus_held_nxt;
      ccd_done_r      <= ccd_done_nxt;
      faw_done_r      <= faw_done_nxt;
      faw_next_done_r <= faw_next_done_nxt;
      rtw_done_r      <= rtw_done_nxt;
      wtr_done_r      <= wtr_done_nxt;
      rrefd_done_r    <= rrefd_done_nxt;
      rd_bus_done_r   <= rd_bus_done_nxt;
      wr_bus_done_r   <= wr_bus_done_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Done flags against their counters
  localparam int CHANNEL_FLAGS = 6 + NUM_GROUPS;

  logic [NUM_SLACK-1:0][CHANNEL_FLAGS-1:0] channel_done_seen;
  logic [NUM_SLACK-1:0][CHANNEL_FLAGS-1:0] channel_done_want;

  always_comb begin
    for (int s = 0; s < NUM_SLACK; s++) begin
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

  a_channel_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) channel_done_seen == channel_done_want);

  // Flags with the previous cycle's command, against the larger of the
  // counter and the load that applied at the command's grant. A timing
  // write in between applies only to later commands.
  function automatic tck_t wait_now(tck_t value, logic load, tck_t interval);
    return (load && (interval > value)) ? interval : value;
  endfunction

  logic rd_beyond_granted_r;

  always_ff @(posedge i_clk) begin
    rd_beyond_granted_r <= rd_beyond_window[i_col_phase_nxt];
  end

  logic [NUM_SLACK-1:0][           5:0] channel_now_seen;
  logic [NUM_SLACK-1:0][           5:0] channel_now_want;
  logic [NUM_SLACK-1:0][NUM_GROUPS-1:0] group_now_seen;
  logic [NUM_SLACK-1:0][NUM_GROUPS-1:0] group_now_want;

  always_comb begin
    logic col_write;
    logic act_any;
    logic ref_any;
    tck_t faw_oldest;
    col_write = i_col_valid && !i_col_read;
    act_any = i_row_valid && (i_row_kind == CMD_ACT);
    ref_any = i_row_valid && (i_row_kind == CMD_REFPB);
    faw_oldest = act_any ? tck_t'(faw_wait_r[FAW_ACTS-2]) : tck_t'(faw_wait_r[FAW_ACTS-1]);
    for (int s = 0; s < NUM_SLACK; s++) begin
      channel_now_seen[s] = {
        o_faw_done[s],
        o_rtw_done[s],
        o_wtr_done[s],
        o_rrefd_done[s],
        o_rd_bus_done[s],
        wr_bus_done[s]
      };
      channel_now_want[s] = {
        wait_done(faw_oldest, 2'(s)),
        wait_done(
          wait_now(tck_t'(rtw_wait_r), i_col_valid && i_col_read, tck_t'(i_col_early.rd_wr)), 2'(s)
        ),
        wait_done(wait_now(tck_t'(wtr_wait_r), col_write, tck_t'(i_col_early.wr_rd)), 2'(s)),
        wait_done(wait_now(tck_t'(rrefd_wait_r), ref_any, tck_t'(i_row_early.ref_ref)), 2'(s)),
        wait_done(
          wait_now(
            tck_t'(rd_bus_wait_r),
            i_col_valid,
            i_col_read ? tck_t'(i_col_early.same_bus) : tck_t'(i_col_early.wr_bus_rd)
          ),
          2'(s)
        ),
        wait_done(
          wait_now(
            tck_t'(wr_bus_wait_r),
            i_col_valid && (!i_col_read || rd_beyond_granted_r),
            i_col_read ? tck_t'(i_col_early.rd_bus_wr) : tck_t'(i_col_early.same_bus)
          ),
          2'(s)
        )
      };
      for (int g = 0; g < NUM_GROUPS; g++) begin
        group_now_seen[s][g] = o_ccd_done[g][s];
        group_now_want[s][g] =
            wait_done(wait_now(tck_t'(ccd_wait_r[g]), i_col_valid, tck_t'(ccd_early[g])), 2'(s));
      end
    end
  end

  a_channel_now :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) channel_now_seen == channel_now_want);
  a_group_now :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) group_now_seen == group_now_want);

  // Channel counters in range
  a_wtr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(wtr_wait_r) <= WAIT_MAX);
  a_rd_bus_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(rd_bus_wait_r) <= BUS_MAX);
  a_wr_bus_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(wr_bus_wait_r) <= BUS_MAX);
`endif

endmodule
