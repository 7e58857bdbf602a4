// =============================================================================
// cou_phy_track.svh : PHY model checks of training and drift tracking
// =============================================================================

    // -------------------------------------------------------------------------
    // Arming
    // -------------------------------------------------------------------------
    // The test arms the burst rules when it starts training, since software
    // PHY_CTL writes are not bound by them, and the center check once it
    // sees training finished. The step rule and the round checks arm
    // themselves at the last training write of the main taps. A core reset
    // disarms all of them, because the controller then waits to be trained
    // again.
    // Time a stopped round may take to finish its shadow writes and commit
    localparam int    TRACK_FINISH_CYCLES = 512;

    bit               rules;
    bit               tracking;
    bit               center_check;
    real              center_limit = 2.0;
    longint           tracking_from = -1;

    // -------------------------------------------------------------------------
    // Bursts in flight on this pseudo-channel
    // -------------------------------------------------------------------------
    // A read is in flight from its RD to the capture of its last lane, a
    // write from its WR to its data launch. Every burst seen so far started
    // at or before the current cycle, so the latest end of each kind tells
    // whether one is in flight.
    longint           end_any = -1;
    longint           end_any_cmd = -1;
    bit [2:0]         end_any_kind;
    longint           end_read = -1;
    longint           end_probe_read[NUM_PROBE_SETS];
    longint           end_probe_write[NUM_PROBE_SETS];
    longint           end_client = -1;

    // Commits: the data-window check, how many fell between client bursts,
    // and the lag from a round's last probe result to its commit
    longint           commits;
    longint           commit_violations;
    longint           commits_in_stream;
    longint           max_lag;
    longint           round_results_at = -1;
    bit               bus_last_write;
    bit               bus_last_valid;

    // -------------------------------------------------------------------------
    // Figures
    // -------------------------------------------------------------------------
    longint           updates_checked;
    longint           main_updates[2];
    int               max_step;
    longint           step_violations;
    longint           burst_violations;
    longint           other_updates;
    real              max_rd_distance;
    real              max_wr_distance;
    longint           center_violations;
    string            first_center_violation;

    // Data bus use while tracking, in bursts of two tCK and in tCK of
    // turnaround, timed by the data on the bus
    longint           bus_from = -1;
    longint           col_bursts;
    longint           tracking_bursts;
    longint           tracking_reads;
    longint           tracking_writes;
    longint           probe_reads;
    longint           probe_writes;
    longint           tracking_turn_tck;
    longint           last_col_tck = -1;
    bit               last_col_write;

    // Turnarounds since the last client burst, for the share of them that
    // the tracking bursts in between add
    longint           turn_run_tck;
    bit               turn_run_tracking;
    bit               last_client_valid;
    bit               last_client_write;

    // Longest time between two probes of one edge of one bit, by direction
    // (write) and edge (high), from the command of each probe burst
    longint           probe_last[2][2][DQ_BITS];
    longint           probe_interval_max[2];
    int               probe_interval_bit[2];
    longint           probe_interval_at[2];
    longint           probe_level_skipped;

    // End of the measurement of bus use and probe intervals
    longint           figures_end = -1;

    // Once the test has stopped the tracker, no PHY control update and,
    // from a later cycle, no maintenance burst may follow
    longint           quiet_ctl_from = -1;
    longint           quiet_from = -1;
    longint           quiet_violations;

    function void arm_rules();
      rules = 1;
      quiet_ctl_from = -1;
      quiet_from = -1;
      round_restart_training();
    endfunction

    function void arm_tracking(longint cycle, real limit = 2.0);
      rules = 1;
      tracking = 1;
      center_check = 1;
      center_limit = limit;
      tracking_from = cycle;
      first_center_violation = "";
      restart_figures(cycle);
    endfunction

    function void disarm_tracking();
      rules = 0;
      tracking = 0;
      center_check = 0;
    endfunction

    function void restart_figures(longint cycle);
      main_updates[0] = 0;
      main_updates[1] = 0;
      max_step = 0;
      commits = 0;
      commits_in_stream = 0;
      max_lag = 0;
      other_updates = 0;
      max_rd_distance = 0;
      max_wr_distance = 0;
      bus_from = cycle;
      col_bursts = 0;
      tracking_bursts = 0;
      tracking_reads = 0;
      tracking_writes = 0;
      probe_reads = 0;
      probe_writes = 0;
      tracking_turn_tck = 0;
      last_col_tck = -1;
      turn_run_tck = 0;
      turn_run_tracking = 0;
      last_client_valid = 0;
      foreach (probe_last[w, e, d]) probe_last[w][e][d] = cycle;
      probe_interval_max[0] = 0;
      probe_interval_max[1] = 0;
      probe_interval_bit[0] = -1;
      probe_interval_bit[1] = -1;
      probe_interval_at[0] = -1;
      probe_interval_at[1] = -1;
      figures_end = -1;
      probe_level_skipped = 0;
    endfunction

    function void track_core_reset(longint cycle);
      if (rules) tb_info(name, $sformatf("training and tracking checks disarmed by the core reset at cycle %0d", cycle));
      disarm_tracking();
      quiet_ctl_from = -1;
      quiet_from = -1;
      round_restart_training();
    endfunction

    // -------------------------------------------------------------------------
    // Bursts
    // -------------------------------------------------------------------------
    function void add_busy(longint start, longint stop, bit [2:0] kind, int probe);
      if (stop > end_any) begin
        end_any = stop;
        end_any_cmd = start;
        end_any_kind = kind;
      end
      if (!kind[2] && stop > end_read) end_read = stop;
      if (probe != 0 && !kind[2] && stop > end_probe_read[probe-1]) end_probe_read[probe-1] = stop;
      if (probe != 0 && kind[2] && stop > end_probe_write[probe-1]) end_probe_write[probe-1] = stop;
      if (kind[0] && stop > end_client) end_client = stop;
    endfunction

    function string kind_text(bit [2:0] kind);
      string text = kind[0] ? "client" : "maintenance";
      if (kind[1]) text = {"probe ", text};
      return {text, kind[2] ? " write" : " read"};
    endfunction

    // Least data-bus gap, in tCK, that the timing forces between a burst
    // and the next one of the other direction
    function longint forced_gap(bit from_write, bit to_write);
      longint gap;
      if (from_write == to_write) return 0;
      if (from_write) return dram.tm.t(TM_WTR) + dram.tm.t(TM_RL);
      gap = dram.tm.t(TM_RTW) + dram.tm.t(TM_WL) - dram.tm.t(TM_RL) - 2;
      return (gap > 0) ? gap : 0;
    endfunction

    // t is the first tCK of the burst's data on the bus. A direction turn
    // is charged at the forced gap or the gap seen, whichever is smaller,
    // so idle time is never charged. Turns in a run of bursts between two
    // client bursts are charged to tracking when the run holds a tracking
    // burst, less the turn the two client bursts would have needed anyway.
    function void count_bus(longint t, bit write, bit probe, bit client);
      if (!tracking || figures_end >= 0) return;
      col_bursts++;
      if (!client) begin
        tracking_bursts++;
        if (write) tracking_writes++;
        else tracking_reads++;
      end
      if (probe && write) probe_writes++;
      if (probe && !write) probe_reads++;
      if (last_col_tck >= 0 && write != last_col_write) begin
        longint seen = t - last_col_tck - 2;
        longint forced = forced_gap(last_col_write, write);
        turn_run_tck += (seen < forced) ? seen : forced;
      end
      if (client) begin
        if (turn_run_tracking) begin
          longint base = last_client_valid ? forced_gap(last_client_write, write) : 0;
          if (turn_run_tck > base) tracking_turn_tck += turn_run_tck - base;
        end
        turn_run_tck = 0;
        turn_run_tracking = 0;
        last_client_valid = 1;
        last_client_write = write;
      end else begin
        turn_run_tracking = 1;
      end
      last_col_tck = t;
      last_col_write = write;
    endfunction

    // Turnaround tCK charged to tracking, with a run still open at the end
    // charged in full
    function longint turn_tck();
      return tracking_turn_tck + (turn_run_tracking ? turn_run_tck : 0);
    endfunction

    // Each commit holds one data cycle, two tCK
    function longint commit_tck();
      return 2 * commits;
    endfunction

    // -------------------------------------------------------------------------
    // Probe edges
    // -------------------------------------------------------------------------
    // A probe burst probes, per bit, the low edge when its probe tap lies
    // below the main tap and the high edge when above. A probe tap equal to
    // the main tap probes neither and is counted.
    function void note_interval(bit write, int d, longint gap, longint at);
      if (gap > probe_interval_max[write]) begin
        probe_interval_max[write] = gap;
        probe_interval_bit[write] = d;
        probe_interval_at[write] = at;
      end
    endfunction

    function void track_probe_edges(longint cycle, bit write, int set);
      if (!tracking || figures_end >= 0) return;
      for (int d = 0; d < DQ_BITS; d++) begin
        int probe = write ? wr_set[set-1][d] : rd_set[set-1][d];
        int main = write ? wr_main[d] : rd_main[d];
        bit high = (probe > main);
        if (probe == main) begin
          probe_level_skipped++;
          continue;
        end
        note_interval(write, d, cycle - probe_last[write][high][d], cycle);
        probe_last[write][high][d] = cycle;
      end
    endfunction

    // Ends the measurement of bus use and probe intervals, counting the
    // time since each edge's last probe
    function void close_figures(longint cycle);
      if (!tracking || figures_end >= 0) return;
      foreach (probe_last[w, e, d]) note_interval(w, d, cycle - probe_last[w][e][d], cycle);
      figures_end = cycle;
    endfunction

    // A stopped tracker abandons its round, so the round checks stop too
    function void expect_quiet(longint ctl_cycle, longint burst_cycle);
      quiet_ctl_from = ctl_cycle;
      quiet_from = burst_cycle;
      round_reset();
    endfunction

    function void quiet_error(longint cycle, string what, longint from);
      quiet_violations++;
      if (quiet_violations <= 4) begin
        err($sformatf("cycle %0d: %s, expected none after the tracker was stopped (checked from cycle %0d)", cycle,
                      what, from));
      end
    endfunction

    function void track_read(longint cycle, longint t, longint present[NUM_LANES], int probe, bit client);
      longint capture = present[0];
      for (int l = 1; l < NUM_LANES; l++) if (present[l] > capture) capture = present[l];
      add_busy(cycle, capture, {1'b0, probe != 0, client}, probe);
      count_bus(t + dram.tm.t(TM_RL), 0, probe != 0, client);
    endfunction

    function void track_write(longint cycle, longint t, int probe, bit client);
      longint launch = (t + dram.tm.t(TM_WL)) / 2;
      add_busy(cycle, launch, {1'b1, probe != 0, client}, probe);
      count_bus(t + dram.tm.t(TM_WL), 1, probe != 0, client);
    endfunction

    // -------------------------------------------------------------------------
    // Commits
    // -------------------------------------------------------------------------
    // A commit presented in cycle k changes the main taps between data
    // cycles k - 1 and k, so no data window [s, s + 2) may overlap
    // [2k, 2k + 2). Every burst that could reach that cycle was issued at
    // least three cycles before, so the windows are all known by now.
    function void track_commit(longint cycle);
      longint k2 = 2 * cycle;
      bit     near_client = 0;
      if (quiet_ctl_from >= 0 && cycle >= quiet_ctl_from + TRACK_FINISH_CYCLES) begin
        quiet_error(cycle, "PHY control COMMIT", quiet_ctl_from + TRACK_FINISH_CYCLES);
      end
      if (!rules) return;
      for (longint s = k2 - 1; s <= k2 + 1; s++) begin
        if (data_start.exists(s)) begin
          commit_violations++;
          err($sformatf("cycle %0d: COMMIT while a burst's data is on the byte lanes, its window starting at tCK %0d against the data cycle [%0d, %0d)",
                        cycle, s, k2, k2 + 2));
        end
      end
      if (!tracking) return;
      commits++;
      for (longint s = k2 - 5; s <= k2 + 5; s++) if (data_start.exists(s)) near_client = 1;
      if (near_client) commits_in_stream++;
      if (round_results_at >= 0 && cycle - round_results_at > max_lag) max_lag = cycle - round_results_at;
    endfunction

    // Shadow writes: quiet after a stop, and counted as main-tap updates
    function void track_shadow(phyctl_sel_e sel, int index, int old, int value, longint cycle);
      if (quiet_ctl_from >= 0 && cycle >= quiet_ctl_from + TRACK_FINISH_CYCLES) begin
        quiet_error(cycle, $sformatf("PHY control %s index %0d value %0d", sel.name(), index, value),
                    quiet_ctl_from + TRACK_FINISH_CYCLES);
      end
      if (!rules) return;
      round_watch_training(sel, index, cycle);
      if (tracking && index < DQ_BITS) main_updates[sel == PHYCTL_WR_MAIN]++;
    endfunction

    // -------------------------------------------------------------------------
    // PHY control updates presented in a cycle
    // -------------------------------------------------------------------------
    // Main taps change only with no burst in flight on the pseudo-channel,
    // probe taps only with no probe burst of their direction, and gate
    // offsets and Vref only with no read. After training, a main tap moves
    // by one tap at most.
    function void track_update(phyctl_sel_e sel, int index, int old, int value, longint cycle, int set = 0);
      bit     busy;
      bit     main = (sel == PHYCTL_RD_MAIN || sel == PHYCTL_WR_MAIN);
      longint busy_until = -1;
      string  what;
      if (!main && quiet_ctl_from >= 0 && cycle >= quiet_ctl_from) begin
        quiet_error(cycle, $sformatf("PHY control %s index %0d value %0d", sel.name(), index, value), quiet_ctl_from);
      end
      if (!rules) return;
      updates_checked++;
      if (!main) round_watch_training(sel, index, cycle);
      case (sel)
        PHYCTL_RD_MAIN, PHYCTL_WR_MAIN: ;
        PHYCTL_RD_PROBE: begin
          busy_until = end_probe_read[set-1];
          what = $sformatf("a probe read with set %0d", set);
        end
        PHYCTL_WR_PROBE: begin
          busy_until = end_probe_write[set-1];
          what = $sformatf("a probe write with set %0d", set);
        end
        default: begin
          busy_until = end_read;
          what = "a read";
        end
      endcase
      if (busy_until >= cycle) begin
        burst_violations++;
        err($sformatf("cycle %0d: %s index %0d set to %0d while %s is in flight until cycle %0d", cycle,
                      sel.name(), index, value, what, busy_until));
      end
      if (main && (tracking || (trained_at >= 0 && trained_at < cycle))) begin
        int step = (value > old) ? value - old : old - value;
        if (step > max_step) max_step = step;
        if (step > 1) begin
          step_violations++;
          err($sformatf("cycle %0d: %s of DQ %0d stepped from %0d to %0d, more than one tap", cycle, sel.name(),
                        index, old, value));
        end
      end
      if (main && trained_at >= 0 && trained_at < cycle) begin
        round_main_update(sel == PHYCTL_WR_MAIN, index, old, value, cycle);
      end
      if (!tracking) return;
      if (sel == PHYCTL_GATE || sel == PHYCTL_VREF) other_updates++;
    endfunction

    // -------------------------------------------------------------------------
    // Every cycle: distance of the main taps to the true centers
    // -------------------------------------------------------------------------
    function void track_cycle(longint cycle);
      if (rules && trained_at >= 0 && trained_at < cycle && !round_started) begin
        round_start_windows(cycle);
      end
      if (!center_check) return;
      for (int d = 0; d < DQ_BITS; d++) begin
        real rd = abs_real(rd_main[d] - rd_center[d]);
        real wr = abs_real(wr_main[d] - wr_center[d]);
        if (rd > max_rd_distance) max_rd_distance = rd;
        if (wr > max_wr_distance) max_wr_distance = wr;
        if (rd > center_limit || wr > center_limit) begin
          center_violations++;
          if (first_center_violation == "") begin
            first_center_violation = $sformatf(
                "cycle %0d: DQ %0d read tap %0d for center %.2f, write tap %0d for center %.2f", cycle, d,
                rd_main[d], rd_center[d], wr_main[d], wr_center[d]);
            err($sformatf("%s, more than %.1f taps off", first_center_violation, center_limit));
          end
        end
      end
    endfunction

    // -------------------------------------------------------------------------
    // Reports
    // -------------------------------------------------------------------------
    // Worst distance of the trained state to the true eye
    function void center_errors(output real rd_worst, output real wr_worst, output int gate_bad,
                                output int rd_bit, output int wr_bit);
      rd_worst = 0;
      wr_worst = 0;
      rd_bit = -1;
      wr_bit = -1;
      gate_bad = 0;
      for (int l = 0; l < NUM_LANES; l++) if (gate[l] != gate_skew[l]) gate_bad++;
      for (int d = 0; d < DQ_BITS; d++) begin
        real rd = abs_real(rd_main[d] - rd_center[d]);
        real wr = abs_real(wr_main[d] - wr_center[d]);
        if (rd >= rd_worst) begin
          rd_worst = rd;
          rd_bit = d;
        end
        if (wr >= wr_worst) begin
          wr_worst = wr;
          wr_bit = d;
        end
      end
    endfunction

    function longint tracking_cycles(longint cycle);
      if (bus_from < 0) return 0;
      return ((figures_end >= 0) ? figures_end : cycle) - bus_from;
    endfunction

    // Share of data-bus cycles taken by tracking bursts, and with the
    // direction turns next to them
    function real tracking_share(longint cycle);
      longint n = tracking_cycles(cycle);
      return (n <= 0) ? 0.0 : real'(tracking_bursts) / real'(n);
    endfunction

    function real tracking_share_turns(longint cycle);
      longint n = tracking_cycles(cycle);
      return (n <= 0) ? 0.0 : real'(2 * tracking_bursts + turn_tck() + commit_tck()) / real'(2 * n);
    endfunction

    function string tracking_summary(longint cycle);
      return $sformatf(
          "%0d cycles: %0d main updates (read %0d, write %0d, largest step %0d), %0d commits (%0d between client bursts, %0d on a data window, longest lag from a round's last probe result %0d cycles), %0d step and %0d burst violations, %0d gate or Vref updates, worst distance read %.2f write %.2f, tracking bursts %0d (probe reads %0d, probe writes %0d) = %.3f%% of data-bus cycles, %.3f%% with %0d tCK of turnarounds and %0d of commits, longest probe interval read %0d (DQ %0d, ending at cycle %0d) write %0d (DQ %0d, ending at cycle %0d) cycles, %0d probe taps level with the main tap, client errors %0d",
          tracking_cycles(cycle), main_updates[0] + main_updates[1], main_updates[0], main_updates[1], max_step,
          commits, commits_in_stream, commit_violations, max_lag, step_violations, burst_violations, other_updates,
          max_rd_distance, max_wr_distance, tracking_bursts, probe_reads, probe_writes, 100.0 * tracking_share(cycle),
          100.0 * tracking_share_turns(cycle), turn_tck(), commit_tck(), probe_interval_max[0], probe_interval_bit[0],
          probe_interval_at[0], probe_interval_max[1], probe_interval_bit[1], probe_interval_at[1],
          probe_level_skipped, client_errors());
    endfunction
