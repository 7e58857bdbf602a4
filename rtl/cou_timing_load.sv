// =============================================================================
// cou_timing_load.sv : counter load table from the timing registers
// =============================================================================

module cou_timing_load
  import cou_pkg::*;
  import cou_timing_pkg::*;
(
    input logic    i_clk,
    input timing_t i_timing,

    output row_load_t [NUM_PHASES-1:0] o_row_load,
    output col_load_t [NUM_PHASES-1:0] o_col_load,
    output row_load_t [NUM_PHASES-1:0] o_row_late,
    output col_load_t [NUM_PHASES-1:0] o_col_late,
    output row_over_t [NUM_PHASES-1:0] o_row_over,
    output col_over_t [NUM_PHASES-1:0] o_col_over,

    // Write slots of the next cycle that a read granted now in each phase
    // blocks, from the table as it will stand next cycle
    output slack_done_t [NUM_PHASES-1:0] o_rd_block_next
);

  row_load_t [NUM_PHASES-1:0] row_load_r;
  row_load_t [NUM_PHASES-1:0] row_load_nxt;
  col_load_t [NUM_PHASES-1:0] col_load_r;
  col_load_t [NUM_PHASES-1:0] col_load_nxt;
  row_load_t [NUM_PHASES-1:0] row_late_r;
  row_load_t [NUM_PHASES-1:0] row_late_nxt;
  col_load_t [NUM_PHASES-1:0] col_late_r;
  col_load_t [NUM_PHASES-1:0] col_late_nxt;
  row_over_t [NUM_PHASES-1:0] row_over_r;
  row_over_t [NUM_PHASES-1:0] row_over_nxt;
  col_over_t [NUM_PHASES-1:0] col_over_r;
  col_over_t [NUM_PHASES-1:0] col_over_nxt;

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

  // The same loads one cycle later, for a command that reaches the counters
  // in the cycle after its grant
  always_comb begin
    for (int p = 0; p < NUM_PHASES; p++) begin
      row_late_nxt[p].act_act   = wait_t'(cycle_less(tck_t'(row_load_nxt[p].act_act)));
      row_late_nxt[p].pre_act   = wait_t'(cycle_less(tck_t'(row_load_nxt[p].pre_act)));
      row_late_nxt[p].act_pre   = short_wait_t'(cycle_less(tck_t'(row_load_nxt[p].act_pre)));
      row_late_nxt[p].act_rd    = short_wait_t'(cycle_less(tck_t'(row_load_nxt[p].act_rd)));
      row_late_nxt[p].act_wr    = short_wait_t'(cycle_less(tck_t'(row_load_nxt[p].act_wr)));
      row_late_nxt[p].rrd_other = short_wait_t'(cycle_less(tck_t'(row_load_nxt[p].rrd_other)));
      row_late_nxt[p].rrd_group = short_wait_t'(cycle_less(tck_t'(row_load_nxt[p].rrd_group)));
      row_late_nxt[p].faw       = short_wait_t'(cycle_less(tck_t'(row_load_nxt[p].faw)));
      row_late_nxt[p].ref_ref   = short_wait_t'(cycle_less(tck_t'(row_load_nxt[p].ref_ref)));
      row_late_nxt[p].ref_bank  = cycle_less(row_load_nxt[p].ref_bank);

      col_late_nxt[p].rda_act   = wait_t'(cycle_less(tck_t'(col_load_nxt[p].rda_act)));
      col_late_nxt[p].wra_act   = wait_t'(cycle_less(tck_t'(col_load_nxt[p].wra_act)));
      col_late_nxt[p].rd_pre    = wait_t'(cycle_less(tck_t'(col_load_nxt[p].rd_pre)));
      col_late_nxt[p].wr_pre    = wait_t'(cycle_less(tck_t'(col_load_nxt[p].wr_pre)));
      col_late_nxt[p].ccd_other = short_wait_t'(cycle_less(tck_t'(col_load_nxt[p].ccd_other)));
      col_late_nxt[p].ccd_group = short_wait_t'(cycle_less(tck_t'(col_load_nxt[p].ccd_group)));
      col_late_nxt[p].rd_wr     = short_wait_t'(cycle_less(tck_t'(col_load_nxt[p].rd_wr)));
      col_late_nxt[p].wr_rd     = wait_t'(cycle_less(tck_t'(col_load_nxt[p].wr_rd)));
      col_late_nxt[p].rd_bus_wr = wait_t'(cycle_less(tck_t'(col_load_nxt[p].rd_bus_wr)));
      col_late_nxt[p].wr_bus_rd = wait_t'(cycle_less(tck_t'(col_load_nxt[p].wr_bus_rd)));
      col_late_nxt[p].same_bus  = wait_t'(cycle_less(tck_t'(col_load_nxt[p].same_bus)));
    end
  end

  // Slacks each load exceeds, so that no compare follows the command decode
  always_comb begin
    for (int p = 0; p < NUM_PHASES; p++) begin
      row_over_nxt[p].act_act   = slack_over(tck_t'(row_load_nxt[p].act_act));
      row_over_nxt[p].pre_act   = slack_over(tck_t'(row_load_nxt[p].pre_act));
      row_over_nxt[p].act_pre   = slack_over(tck_t'(row_load_nxt[p].act_pre));
      row_over_nxt[p].act_rd    = slack_over(tck_t'(row_load_nxt[p].act_rd));
      row_over_nxt[p].act_wr    = slack_over(tck_t'(row_load_nxt[p].act_wr));
      row_over_nxt[p].rrd_other = slack_over(tck_t'(row_load_nxt[p].rrd_other));
      row_over_nxt[p].rrd_group = slack_over(tck_t'(row_load_nxt[p].rrd_group));
      row_over_nxt[p].ref_ref   = slack_over(tck_t'(row_load_nxt[p].ref_ref));
      row_over_nxt[p].ref_bank  = slack_over(row_load_nxt[p].ref_bank);

      col_over_nxt[p].rda_act   = slack_over(tck_t'(col_load_nxt[p].rda_act));
      col_over_nxt[p].wra_act   = slack_over(tck_t'(col_load_nxt[p].wra_act));
      col_over_nxt[p].rd_pre    = slack_over(tck_t'(col_load_nxt[p].rd_pre));
      col_over_nxt[p].wr_pre    = slack_over(tck_t'(col_load_nxt[p].wr_pre));
      col_over_nxt[p].ccd_other = slack_over(tck_t'(col_load_nxt[p].ccd_other));
      col_over_nxt[p].ccd_group = slack_over(tck_t'(col_load_nxt[p].ccd_group));
      col_over_nxt[p].rd_wr     = slack_over(tck_t'(col_load_nxt[p].rd_wr));
      col_over_nxt[p].wr_rd     = slack_over(tck_t'(col_load_nxt[p].wr_rd));
      col_over_nxt[p].rd_bus_wr = slack_over(tck_t'(col_load_nxt[p].rd_bus_wr));
      col_over_nxt[p].wr_bus_rd = slack_over(tck_t'(col_load_nxt[p].wr_bus_rd));
      col_over_nxt[p].same_bus  = slack_over(tck_t'(col_load_nxt[p].same_bus));
    end
  end

  // A read blocks the write slots [lead - 3, lead - 1], lead = RL - WL + p,
  // counted from phase 0 of the cycle after its grant
  always_comb begin
    for (int p = 0; p < NUM_PHASES; p++) begin
      for (int s = 0; s < NUM_SLACK; s++) begin
        o_rd_block_next[p][s] = (col_load_nxt[p].rd_bus_wr > wait_t'(s))
                             && (col_load_nxt[p].rd_bus_wr <= wait_t'(s + 3));
      end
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
    row_late_r <= row_late_nxt;
    col_late_r <= col_late_nxt;
    row_over_r <= row_over_nxt;
    col_over_r <= col_over_nxt;
  end

  assign o_row_load = row_load_r;
  assign o_col_load = col_load_r;
  assign o_row_late = row_late_r;
  assign o_col_late = col_late_r;
  assign o_row_over = row_over_r;
  assign o_col_over = col_over_r;

endmodule
