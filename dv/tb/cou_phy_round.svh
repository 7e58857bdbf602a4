// =============================================================================
// cou_phy_round.svh : PHY model reference of the drift rounds
// =============================================================================

    // -------------------------------------------------------------------------
    // End of training, from the PHY control writes
    // -------------------------------------------------------------------------
    // Training trains PC1 last and ends it with the chosen Vref followed by
    // the 72 read and the 72 write main taps. Once every one of those 144
    // main taps of PC1 has been written after its last VREF update, every
    // later main-tap update on either pseudo-channel belongs to the drift
    // tracker. The two models share the cycle, so it is static.
    static longint    trained_at = -1;
    bit               finish_rd[DQ_BITS];
    bit               finish_wr[DQ_BITS];
    int               finish_count = -1;
    real              train_rd_drift;
    real              train_wr_drift;

    bit               trained_commit_due;

    // -------------------------------------------------------------------------
    // The tracker's windows, rebuilt from the specification's rules
    // -------------------------------------------------------------------------
    // Indexed [write][bit]. The windows start as the training windows on the
    // model's eyes and move by the edge rules on the pass or fail of each
    // probe. A read probe passes where the model's eye holds the probe tap
    // of its set at the command, and a write probe where its read-back
    // returns the data the probe write launched, as the controller decides.
    bit               round_started;
    bit               round_live;
    int               ref_lo[2][DQ_BITS];
    int               ref_hi[2][DQ_BITS];
    int               round_accesses;
    bit               round_result_seen[2][NUM_PROBE_SETS];
    int               round_results;
    bit               pass_inner[2][2][DQ_BITS];
    bit               pass_outer[2][2][DQ_BITS];
    bit [575:0]       probe_sent[NUM_PROBE_SETS];
    bit               probe_sent_valid[NUM_PROBE_SETS];
    bit               round_first_write;
    bit               round_last_write;
    int               round_turns;

    // Main tap expected from the last finished round, -1 when none is due
    int               move_to[2][DQ_BITS];
    int               move_centre[2][DQ_BITS];

    // Drift total at the first access of the running round and of the round
    // whose updates are due, for the dead band of the direction check
    real              round_drift[2];
    real              move_drift[2];

    // -------------------------------------------------------------------------
    // Figures
    // -------------------------------------------------------------------------
    longint           rounds_done;
    longint           probes_checked;
    longint           probe_misplaced;
    longint           moves_checked;
    longint           moves_wrong;
    longint           moves_missing;
    longint           moves_away;
    real              moves_away_worst;
    longint           direction_violations;
    longint           round_errors;
    longint           rounds_ungrouped;
    longint           rounds_against_bus;
    longint           readback_fails;

    // -------------------------------------------------------------------------
    // Arming
    // -------------------------------------------------------------------------
    function void round_clear_progress();
      round_accesses = 0;
      round_results = 0;
      round_turns = 0;
      foreach (round_result_seen[w, i]) round_result_seen[w][i] = 0;
      foreach (probe_sent_valid[i]) probe_sent_valid[i] = 0;
    endfunction

    function void round_reset();
      round_live = 0;
      round_clear_progress();
      foreach (move_to[w, d]) move_to[w][d] = -1;
    endfunction

    function void round_restart_training();
      trained_at = -1;
      trained_commit_due = 0;
      finish_count = -1;
      train_rd_drift = rd_drift_total;
      train_wr_drift = wr_drift_total;
      round_started = 0;
      round_reset();
    endfunction

    function void round_error(string msg);
      round_errors++;
      if (round_errors <= 8) err(msg);
    endfunction

    // Step 5 of PC1 seen in full: its Vref, then all 144 main taps written
    // to their shadows, then the commit that ends training
    function void round_watch_training(phyctl_sel_e sel, int index, longint cycle);
      if (pc != 1 || trained_at >= 0) return;
      if (sel == PHYCTL_VREF) begin
        finish_count = 0;
        foreach (finish_rd[d]) begin
          finish_rd[d] = 0;
          finish_wr[d] = 0;
        end
        return;
      end
      if (finish_count < 0 || index >= DQ_BITS) return;
      if (sel == PHYCTL_RD_MAIN && !finish_rd[index]) begin
        finish_rd[index] = 1;
        finish_count++;
      end
      if (sel == PHYCTL_WR_MAIN && !finish_wr[index]) begin
        finish_wr[index] = 1;
        finish_count++;
      end
      if (finish_count == 2 * DQ_BITS) trained_commit_due = 1;
    endfunction

    // -------------------------------------------------------------------------
    // Starting windows
    // -------------------------------------------------------------------------
    // Longest run of passing taps, the lowest on a tie
    function void eye_window(bit write, int d, output int lo, output int hi);
      int run_lo = -1;
      lo = -1;
      hi = -2;
      for (int t = 0; t <= 64; t++) begin
        bit pass = (t < 64) && (write ? write_ok(d, t) : read_ok(d, t));
        if (pass) begin
          if (run_lo < 0) run_lo = t;
        end else if (run_lo >= 0) begin
          if (t - 1 - run_lo > hi - lo) begin
            lo = run_lo;
            hi = t - 1;
          end
          run_lo = -1;
        end
      end
    endfunction

    // The training windows hold only for eyes that stood still while
    // training swept them, so a drift during training leaves the check
    // undecided, which is an error.
    function void round_start_windows(longint cycle);
      round_reset();
      round_started = 1;
      if (rd_drift_total != train_rd_drift || wr_drift_total != train_wr_drift) begin
        round_error($sformatf("cycle %0d: the eyes drifted during training, so the tracker's starting windows are unknown and the round checks cannot run",
                              cycle));
        return;
      end
      for (int w = 0; w < 2; w++) begin
        for (int d = 0; d < DQ_BITS; d++) begin
          eye_window(w == 1, d, ref_lo[w][d], ref_hi[w][d]);
          if (ref_lo[w][d] < 0) begin
            round_error($sformatf("cycle %0d: DQ %0d has no %s window at the end of training", cycle, d,
                                  eye_name(w == 1)));
            return;
          end
        end
      end
      round_drift[0] = rd_drift_total;
      round_drift[1] = wr_drift_total;
      round_live = 1;
    endfunction

    // -------------------------------------------------------------------------
    // Accesses of a round
    // -------------------------------------------------------------------------
    // A round is four probe reads and four probe writes, one per probe-tap
    // set, and a read-back of each probe write. Every one of the 72 probe
    // taps of a probe burst's set and direction must sit on its place at
    // the command: set 1 on lo, 2 on hi, 3 on lo - 1 and 4 on hi + 1, the
    // outer two clamped to the tap range. Before the first access of a
    // round, every main tap due from the round before must have moved.
    function string eye_name(bit write);
      if (write) return "write";
      return "read";
    endfunction

    function int probe_place(bit write, int set, int d);
      bit high = (set == 2 || set == 4);
      bit outer = (set >= 3);
      int last_pass = high ? ref_hi[write][d] : ref_lo[write][d];
      if (!outer) return last_pass;
      if (high) return (last_pass < 63) ? last_pass + 1 : 63;
      return (last_pass > 0) ? last_pass - 1 : 0;
    endfunction

    // Bank of the accesses of probe-tap set s: bank A (11) of VBA 7 for
    // sets 1 and 3, bank B (15) for sets 2 and 4. A read-back takes the set
    // of its column.
    function int round_bank(int set);
      return (set % 2 == 1) ? 11 : 15;
    endfunction

    function void round_access(longint cycle, bit write, int set, int bank, int col);
      int bank_set = (set != 0) ? set : (col >= 16 && col < 16 + NUM_PROBE_SETS) ? col - 15 : 0;
      if (!round_live) return;
      if (bank_set != 0 && bank != round_bank(bank_set)) begin
        round_error($sformatf("cycle %0d: %s of column %0d with set %0d to bank %0d, expected bank %0d", cycle,
                              write ? "write" : "read", col, set, bank, round_bank(bank_set)));
      end
      if (round_accesses == 0) begin
        round_check_moves_done(cycle);
        round_drift[0] = rd_drift_total;
        round_drift[1] = wr_drift_total;
        round_first_write = write;
        round_last_write = write;
        if (bus_last_valid && bus_last_write != write) rounds_against_bus++;
      end else if (write != round_last_write) begin
        round_turns++;
        round_last_write = write;
      end
      round_accesses++;
      if (round_accesses == 3 * NUM_PROBE_SETS && round_turns > 2) rounds_ungrouped++;
      if (set != 0) round_probe(cycle, write, set, col);
    endfunction

    function void round_probe(longint cycle, bit write, int set, int col);
      int misplaced = 0;
      int first_bit = -1;
      if (write && col != 16 + set - 1) begin
        round_error($sformatf("cycle %0d: probe write with set %0d to column %0d, expected %0d", cycle, set, col,
                              16 + set - 1));
      end
      if (!write && col != 0) begin
        round_error($sformatf("cycle %0d: probe read with set %0d of column %0d, expected 0", cycle, set, col));
      end
      for (int d = 0; d < DQ_BITS; d++) begin
        int tap = write ? wr_set[set-1][d] : rd_set[set-1][d];
        probes_checked++;
        if (tap != probe_place(write, set, d)) begin
          misplaced++;
          if (first_bit < 0) first_bit = d;
        end
        if (!write) round_result(0, set, d, !bad_rd_set[set-1][d]);
      end
      if (!write) round_result_done(cycle, 0, set);
      if (misplaced != 0) begin
        int tap = write ? wr_set[set-1][first_bit] : rd_set[set-1][first_bit];
        probe_misplaced += misplaced;
        round_error($sformatf("cycle %0d: probe %s with set %0d has %0d probe taps off their place, first DQ %0d at %0d, expected %0d (window %0d to %0d)",
                              cycle, eye_name(write), set, misplaced, first_bit, tap,
                              probe_place(write, set, first_bit), ref_lo[write][first_bit],
                              ref_hi[write][first_bit]));
      end
    endfunction

    // The burst a probe write launched, before the write eye acts on it
    function void round_probe_write_data(longint cycle, int col, int set, bit [575:0] data);
      if (!round_live || col != 16 + set - 1) return;
      probe_sent[set-1] = data;
      probe_sent_valid[set-1] = 1;
    endfunction

    // A read-back with the main taps, as it is returned
    function void round_readback(longint cycle, int col, bit [575:0] burst);
      int set = col - 16 + 1;
      if (!round_live || set < 1 || set > NUM_PROBE_SETS) return;
      if (!probe_sent_valid[set-1]) begin
        round_error($sformatf("cycle %0d: read-back of column %0d with no probe write of set %0d before it", cycle,
                              col, set));
        return;
      end
      for (int d = 0; d < DQ_BITS; d++) begin
        bit pass = 1;
        for (int w = 0; w < NUM_WORDS; w++) if (burst[72*w+d] != probe_sent[set-1][72*w+d]) pass = 0;
        if (!pass && write_ok(d, wr_set[set-1][d])) readback_fails++;
        round_result(1, set, d, pass);
      end
      probe_sent_valid[set-1] = 0;
      round_result_done(cycle, 1, set);
    endfunction

    function void round_result(bit write, int set, int d, bit pass);
      bit high = (set == 2 || set == 4);
      if (set >= 3) pass_outer[write][high][d] = pass;
      else pass_inner[write][high][d] = pass;
    endfunction

    function void round_result_done(longint cycle, bit write, int set);
      if (round_result_seen[write][set-1]) begin
        round_error($sformatf("cycle %0d: a second %s result of set %0d in one round", cycle, eye_name(write), set));
      end
      round_result_seen[write][set-1] = 1;
      round_results++;
      if (round_results == 2 * NUM_PROBE_SETS) begin
        round_finish();
        round_results_at = cycle;
        round_clear_progress();
      end
    endfunction

    // -------------------------------------------------------------------------
    // Window and main-tap updates of a finished round
    // -------------------------------------------------------------------------
    // lo moves up on a fail at lo, and down on a pass at lo and at lo - 1,
    // not below 0. hi moves down on a fail at hi, and up on a pass at hi and
    // at hi + 1, not above 63. A window that would close keeps its old
    // edges. The main tap then moves one tap towards floor((lo + hi) / 2).
    function void round_finish();
      for (int w = 0; w < 2; w++) begin
        for (int d = 0; d < DQ_BITS; d++) begin
          int lo = ref_lo[w][d];
          int hi = ref_hi[w][d];
          int main = (w == 1) ? wr_main[d] : rd_main[d];
          int centre;
          if (!pass_inner[w][0][d]) lo++;
          else if (pass_outer[w][0][d] && lo > 0) lo--;
          if (!pass_inner[w][1][d]) hi--;
          else if (pass_outer[w][1][d] && hi < 63) hi++;
          if (lo <= hi) begin
            ref_lo[w][d] = lo;
            ref_hi[w][d] = hi;
          end
          centre = (ref_lo[w][d] + ref_hi[w][d]) / 2;
          move_centre[w][d] = centre;
          move_to[w][d] = (main < centre) ? main + 1 : (main > centre) ? main - 1 : main;
        end
        move_drift[w] = round_drift[w];
      end
      rounds_done++;
    endfunction

    function void round_check_moves_done(longint cycle);
      for (int w = 0; w < 2; w++) begin
        for (int d = 0; d < DQ_BITS; d++) begin
          int main = (w == 1) ? wr_main[d] : rd_main[d];
          if (move_to[w][d] >= 0 && main != move_to[w][d]) begin
            moves_missing++;
            round_error($sformatf("cycle %0d: next round started with the %s main tap of DQ %0d at %0d, expected %0d (one tap towards the window centre %0d)",
                                  cycle, eye_name(w == 1), d, main, move_to[w][d], move_centre[w][d]));
          end
          move_to[w][d] = -1;
        end
      end
    endfunction

    // The commit that ends training arms the round checks
    function void round_commit(longint cycle);
      if (pc == 1 && trained_at < 0 && trained_commit_due) begin
        trained_at = cycle;
        trained_commit_due = 0;
        tb_info(name, $sformatf("training commit of the main taps at cycle %0d", cycle));
      end
    endfunction

    // A main-tap update must be the one the last round calls for. Against
    // the model's own eye it must also bring the tap closer to the true
    // centre, or leave it inside the dead band that the specification
    // allows: within one tap of the true centre plus the drift since the
    // start of the round that produced it.
    function void round_main_update(bit write, int index, int old, int value, longint cycle);
      real centre;
      real dist_before;
      real dist_after;
      real band;
      if (!round_live || index >= DQ_BITS) return;
      moves_checked++;
      if (move_to[write][index] < 0) begin
        moves_wrong++;
        round_error($sformatf("cycle %0d: %s main tap of DQ %0d set from %0d to %0d with no round update due",
                              cycle, eye_name(write), index, old, value));
      end else if (value != move_to[write][index]) begin
        moves_wrong++;
        round_error($sformatf("cycle %0d: %s main tap of DQ %0d set from %0d to %0d, expected %0d (one tap towards the window centre %0d, window %0d to %0d)",
                              cycle, eye_name(write), index, old, value, move_to[write][index],
                              move_centre[write][index], ref_lo[write][index], ref_hi[write][index]));
      end
      move_to[write][index] = -1;

      centre = write ? wr_center[index] : rd_center[index];
      dist_before = abs_real(old - centre);
      dist_after = abs_real(value - centre);
      band = 1.0 + ((write ? wr_drift_total : rd_drift_total) - move_drift[write]);
      if (value != old && dist_after >= dist_before) begin
        moves_away++;
        if (dist_after > moves_away_worst) moves_away_worst = dist_after;
        if (dist_after > band) begin
          direction_violations++;
          round_error($sformatf("cycle %0d: %s main tap of DQ %0d moved from %0d to %0d, away from the true centre %.2f and %.2f taps off it, beyond the %.2f allowed",
                                cycle, eye_name(write), index, old, value, centre, dist_after, band));
        end
      end
    endfunction

    function string round_summary();
      return $sformatf(
          "%0d rounds, %0d probe taps checked (%0d off their place), %0d main-tap updates checked (%0d not as the round calls for, %0d missing), %0d moves away from the true centre (worst %.2f taps off, %0d beyond the dead band), %0d rounds with more than two turns, %0d starting against the bus direction, %0d read-back fails inside the write eye, %0d round check errors",
          rounds_done, probes_checked, probe_misplaced, moves_checked, moves_wrong, moves_missing, moves_away,
          moves_away_worst, direction_violations, rounds_ungrouped, rounds_against_bus, readback_fails, round_errors);
    endfunction
