// =============================================================================
// cou_phy_model.svh : PHY model of one pseudo-channel
// =============================================================================

  class cou_phy_model;
    virtual cou_phy_bus_if vif;
    int                    pc;
    string                 name;
    cou_dram_model         dram;

    // Control state from the PHY control port. Main taps are written to
    // their shadows and take effect at a commit. rd_probe and wr_probe are
    // probe-tap set 1, the one training uses, and the sets are indexed by
    // set number less one.
    bit [2:0]              gate[NUM_LANES];
    bit [5:0]              rd_main[DQ_BITS];
    bit [5:0]              rd_shadow[DQ_BITS];
    bit [5:0]              rd_probe[DQ_BITS];
    bit [5:0]              rd_set[NUM_PROBE_SETS][DQ_BITS];
    bit [5:0]              wr_main[DQ_BITS];
    bit [5:0]              wr_shadow[DQ_BITS];
    bit [5:0]              wr_probe[DQ_BITS];
    bit [5:0]              wr_set[NUM_PROBE_SETS][DQ_BITS];
    bit [5:0]              vref;

    // True device and board behavior
    int                    gate_skew[NUM_LANES];
    real                   rd_center[DQ_BITS];
    real                   wr_center[DQ_BITS];
    int                    vref_opt[DQ_BITS];
    real                   eye_half_width = 8;
    real                   vref_taps_per_code = 4;
    real                   write_half_width = 8;
    bit                    ctl_range_check = 1;
    bit                    ctl_trace;

    // Board randomization knobs, in taps and Vref codes
    int                    gate_skew_max = 7;
    int                    rd_lane_spread = 6;
    int                    rd_bit_spread = 3;
    int                    wr_lane_spread = 6;
    int                    wr_bit_spread = 3;
    int                    vref_base_spread = 8;
    int                    vref_bit_spread = 4;

    // Drift in taps per microsecond. Each bit moves its read and its write
    // center in its own direction and turns back at the drift limits, so
    // that both eye edges stay inside the tap range.
    real                   cycle_ns = 1.876;
    real                   rd_drift_rate;
    real                   wr_drift_rate;
    real                   rd_drift_dir[DQ_BITS];
    real                   wr_drift_dir[DQ_BITS];
    real                   drift_low = 12.0;
    real                   drift_high = 51.0;
    real                   rd_drift_total;
    real                   wr_drift_total;

    // Bits sampled outside the eye, recomputed on any change
    bit [DQ_BITS-1:0]      bad_rd_main;
    bit [DQ_BITS-1:0]      bad_rd_set[NUM_PROBE_SETS];
    bit [DQ_BITS-1:0]      bad_wr_main;
    bit [DQ_BITS-1:0]      bad_wr_set[NUM_PROBE_SETS];
    bit                    eye_dirty = 1;

    // Read lanes waiting to be presented, by cycle
    bit [575:0]            sched_data[longint];
    bit [8:0]              sched_valid[longint];

    // Reads with the main taps, sampled when their data is on the bus
    typedef struct {
      longint     data_cycle;
      longint     present[NUM_LANES];
      bit         client;
      cmd_e       kind;
      bit [3:0]   bank;
      bit [4:0]   col;
      bit         readback;
    } main_read_t;
    main_read_t            main_reads[$];

    // Writes waiting for their data, by tck. A probe write carries the bits
    // outside the eye at its WR, a main-tap write is judged at its data.
    typedef struct {
      bit               main;
      bit [DQ_BITS-1:0] bad;
      bit               client;
      string            what;
      int               probe_set;
      int               col;
    } write_rec_t;
    write_rec_t            wr_by_tck[longint];

    // Data windows on the bus, by first tCK, for the commit check
    bit                    data_start[longint];

    // One-shot read error injection
    bit [22:0]             inject_key[$];
    int                    inject_bits[$][$];

    // Recovery after a core reset alone. The PREA that ends it is expected
    // within PREA_SLACK cycles of the quiet window, a bound of this testbench.
    localparam int         PREA_SLACK = 100;
    longint                quiet_until = -1;
    bit                    need_prea;

    longint                reads;
    longint                writes;

    // Client data errors: non-probe accesses outside the maintenance region
    // with a bit outside its eye or a lane at the wrong gate, and client
    // reads served in read-pattern mode
    longint                client_reads;
    longint                client_writes;
    longint                client_rd_errors;
    longint                client_wr_errors;
    longint                client_error_bits;
    longint                client_pattern_reads;
    string                 first_client_error;

    `include "cou_phy_track.svh"
    `include "cou_phy_round.svh"

    function new(int pc, virtual cou_phy_bus_if vif, cou_dram_model dram);
      int rate_ns;
      this.pc = pc;
      this.vif = vif;
      this.dram = dram;
      this.name = $sformatf("phy%0d", pc);
      for (int l = 0; l < NUM_LANES; l++) begin
        gate[l] = 0;
        gate_skew[l] = 0;
      end
      for (int d = 0; d < DQ_BITS; d++) begin
        rd_main[d] = 32;
        rd_shadow[d] = 32;
        rd_probe[d] = 32;
        wr_main[d] = 32;
        wr_shadow[d] = 32;
        wr_probe[d] = 32;
        for (int s = 0; s < NUM_PROBE_SETS; s++) begin
          rd_set[s][d] = 32;
          wr_set[s][d] = 32;
        end
        rd_center[d] = 32;
        wr_center[d] = 32;
        vref_opt[d] = 32;
        rd_drift_dir[d] = 1;
        wr_drift_dir[d] = 1;
      end
      vref = 32;

      if ($test$plusargs("PHYCTL_TRACE")) ctl_trace = 1;

      // Plusargs, for runs of tests that do not set the board themselves
      if ($test$plusargs("PHY_BOARD")) randomize_board();
      if ($value$plusargs("PHY_DRIFT_NS_PER_TAP=%d", rate_ns) && rate_ns > 0) begin
        set_drift(1000.0 / rate_ns, 1000.0 / rate_ns);
      end
      if ($value$plusargs("PHY_RD_DRIFT_NS_PER_TAP=%d", rate_ns) && rate_ns > 0) begin
        set_drift(1000.0 / rate_ns, wr_drift_rate);
      end
      if ($value$plusargs("PHY_WR_DRIFT_NS_PER_TAP=%d", rate_ns) && rate_ns > 0) begin
        set_drift(rd_drift_rate, 1000.0 / rate_ns);
      end
    endfunction

    function void err(string msg);
      tb_error(name, msg);
    endfunction

    function void init();
      vif.rdata_valid = '0;
      vif.rdata = '0;
    endfunction

    // -------------------------------------------------------------------------
    // Skews and eye model
    // -------------------------------------------------------------------------
    function void set_gate_skew(int lane, int s);
      gate_skew[lane] = s;
    endfunction

    function void set_read_center(int d, real c);
      rd_center[d] = c;
      eye_dirty = 1;
    endfunction

    function void set_write_center(int d, real c);
      wr_center[d] = c;
      eye_dirty = 1;
    endfunction

    function void set_vref_opt(int d, int v);
      vref_opt[d] = v;
      eye_dirty = 1;
    endfunction

    function int spread(int s);
      return (s <= 0) ? 0 : $urandom_range(2 * s) - s;
    endfunction

    function void randomize_skews(int max_gate, int center_spread, int vref_spread);
      for (int l = 0; l < NUM_LANES; l++) gate_skew[l] = $urandom_range(max_gate);
      for (int d = 0; d < DQ_BITS; d++) begin
        rd_center[d] = 32 + spread(center_spread);
        wr_center[d] = 32 + spread(center_spread);
        vref_opt[d] = 32 + spread(vref_spread);
      end
      eye_dirty = 1;
    endfunction

    // Lane skews plus per-bit skews, and a Vref optimum that is off the
    // reset code for the whole pseudo-channel and spread per bit
    function void randomize_board();
      int vref_base = 32 + spread(vref_base_spread);
      for (int l = 0; l < NUM_LANES; l++) begin
        int rd_lane = 32 + spread(rd_lane_spread);
        int wr_lane = 32 + spread(wr_lane_spread);
        gate_skew[l] = $urandom_range(gate_skew_max);
        for (int i = 0; i < 8; i++) begin
          int d = 8 * l + i;
          rd_center[d] = rd_lane + spread(rd_bit_spread) + ($urandom_range(99) / 100.0 - 0.5);
          wr_center[d] = wr_lane + spread(wr_bit_spread) + ($urandom_range(99) / 100.0 - 0.5);
          vref_opt[d] = vref_base + spread(vref_bit_spread);
          if (vref_opt[d] < 0) vref_opt[d] = 0;
          if (vref_opt[d] > 63) vref_opt[d] = 63;
        end
      end
      eye_dirty = 1;
    endfunction

    function void set_drift(real rd_taps_per_us, real wr_taps_per_us);
      rd_drift_rate = rd_taps_per_us;
      wr_drift_rate = wr_taps_per_us;
      for (int d = 0; d < DQ_BITS; d++) begin
        rd_drift_dir[d] = $urandom_range(1) ? 1.0 : -1.0;
        wr_drift_dir[d] = $urandom_range(1) ? 1.0 : -1.0;
      end
    endfunction

    // Every bit of a lane drifts one way, +1.0 up or -1.0 down
    function void set_lane_drift_dir(int lane, real rd_dir, real wr_dir);
      for (int i = 0; i < 8; i++) begin
        rd_drift_dir[8*lane+i] = rd_dir;
        wr_drift_dir[8*lane+i] = wr_dir;
      end
    endfunction

    function void reverse_drift();
      for (int d = 0; d < DQ_BITS; d++) begin
        rd_drift_dir[d] = -rd_drift_dir[d];
        wr_drift_dir[d] = -wr_drift_dir[d];
      end
    endfunction

    function real abs_real(real x);
      return (x < 0) ? -x : x;
    endfunction

    function real read_half(int d, int code);
      return eye_half_width - abs_real(real'(code - vref_opt[d])) / vref_taps_per_code;
    endfunction

    function bit read_ok(int d, int tap, int code = -1);
      return abs_real(tap - rd_center[d]) <= read_half(d, (code < 0) ? vref : code);
    endfunction

    function bit write_ok(int d, int tap);
      return abs_real(tap - wr_center[d]) <= write_half_width;
    endfunction

    function void update_eye();
      for (int d = 0; d < DQ_BITS; d++) begin
        bad_rd_main[d] = !read_ok(d, rd_main[d]);
        bad_wr_main[d] = !write_ok(d, wr_main[d]);
        for (int s = 0; s < NUM_PROBE_SETS; s++) begin
          bad_rd_set[s][d] = !read_ok(d, rd_set[s][d]);
          bad_wr_set[s][d] = !write_ok(d, wr_set[s][d]);
        end
      end
      eye_dirty = 0;
    endfunction

    function real move(real c, ref real dir, real step);
      c += dir * step;
      if (c > drift_high) begin
        c = 2.0 * drift_high - c;
        dir = -1.0;
      end else if (c < drift_low) begin
        c = 2.0 * drift_low - c;
        dir = 1.0;
      end
      return c;
    endfunction

    function void drift();
      real rd_step = rd_drift_rate * cycle_ns / 1000.0;
      real wr_step = wr_drift_rate * cycle_ns / 1000.0;
      if (rd_step == 0.0 && wr_step == 0.0) return;
      for (int d = 0; d < DQ_BITS; d++) begin
        if (rd_step != 0.0) rd_center[d] = move(rd_center[d], rd_drift_dir[d], rd_step);
        if (wr_step != 0.0) wr_center[d] = move(wr_center[d], wr_drift_dir[d], wr_step);
      end
      rd_drift_total += rd_step;
      wr_drift_total += wr_step;
      eye_dirty = 1;
    endfunction

    // Region of training and drift patterns: row 16383 of VBA 7 (banks 11 and 15)
    function bit maint_region(bit [3:0] bank, bit [13:0] row);
      return (bank == 4'd11 || bank == 4'd15) && row == 14'h3FFF;
    endfunction

    // -------------------------------------------------------------------------
    // PHY control port
    // -------------------------------------------------------------------------
    function void apply_ctl(phyctl_sel_e sel, int index, int value, longint cycle);
      bit range_bad = 0;
      if (ctl_trace) tb_info(name, $sformatf("PHY control %s index %0d value %0d at cycle %0d", sel.name(), index, value, cycle));
      case (sel)
        PHYCTL_GATE: begin
          range_bad = (index >= NUM_LANES) || (value > 7);
          if (index < NUM_LANES) begin
            track_update(sel, index, gate[index], value, cycle);
            gate[index] = 3'(value);
          end
        end
        PHYCTL_RD_PROBE, PHYCTL_WR_PROBE: begin
          int set = (value >> 6) & 3;
          int tap = value & 63;
          range_bad = (index >= DQ_BITS);
          if (index < DQ_BITS) begin
            if (sel == PHYCTL_RD_PROBE) begin
              track_update(sel, index, rd_set[set][index], tap, cycle, set + 1);
              rd_set[set][index] = 6'(tap);
              if (set == 0) rd_probe[index] = 6'(tap);
            end else begin
              track_update(sel, index, wr_set[set][index], tap, cycle, set + 1);
              wr_set[set][index] = 6'(tap);
              if (set == 0) wr_probe[index] = 6'(tap);
            end
          end
        end
        PHYCTL_RD_MAIN, PHYCTL_WR_MAIN: begin
          range_bad = (index >= DQ_BITS) || (value > 63);
          if (index < DQ_BITS) begin
            if (sel == PHYCTL_RD_MAIN) begin
              track_shadow(sel, index, rd_main[index], value, cycle);
              rd_shadow[index] = 6'(value);
            end else begin
              track_shadow(sel, index, wr_main[index], value, cycle);
              wr_shadow[index] = 6'(value);
            end
          end
        end
        PHYCTL_VREF: begin
          range_bad = (value > 63);
          track_update(sel, index, vref, value, cycle);
          vref = 6'(value);
        end
        PHYCTL_COMMIT: begin
          range_bad = (index != 0) || (value != 0);
          commit(cycle);
        end
        default: begin
          err($sformatf("cycle %0d: PHY control with undefined select %0d", cycle, sel));
        end
      endcase
      if (range_bad && ctl_range_check) begin
        err($sformatf("cycle %0d: PHY control %s index %0d value %0d out of range", cycle, sel.name(), index,
                      value));
      end
      eye_dirty = 1;
    endfunction

    // Every shadow becomes the main tap, between data cycle k - 1 and data
    // cycle k, which must hold no burst's data
    function void commit(longint cycle);
      track_commit(cycle);
      for (int d = 0; d < DQ_BITS; d++) begin
        if (rd_shadow[d] != rd_main[d]) track_update(PHYCTL_RD_MAIN, d, rd_main[d], rd_shadow[d], cycle);
        if (wr_shadow[d] != wr_main[d]) track_update(PHYCTL_WR_MAIN, d, wr_main[d], wr_shadow[d], cycle);
        rd_main[d] = rd_shadow[d];
        wr_main[d] = wr_shadow[d];
      end
      round_commit(cycle);
    endfunction

    // -------------------------------------------------------------------------
    // Error injection on the next read of one burst
    // -------------------------------------------------------------------------
    function void inject_read_error(bit [3:0] bank, bit [13:0] row, bit [4:0] col, int bits[$]);
      inject_key.push_back({bank, row, col});
      inject_bits.push_back(bits);
    endfunction

    function bit [575:0] apply_injection(bit [22:0] k, bit [575:0] burst);
      for (int i = 0; i < inject_key.size(); i++) begin
        if (inject_key[i] == k) begin
          foreach (inject_bits[i][j]) burst[inject_bits[i][j]] = ~burst[inject_bits[i][j]];
          inject_key.delete(i);
          inject_bits.delete(i);
          break;
        end
      end
      return burst;
    endfunction

    function void reset_released(longint cycle, bit alone);
      if (alone) begin
        quiet_until = cycle + RECOVERY_CYCLES;
        need_prea = 1;
      end
      track_core_reset(cycle);
    endfunction

    // -------------------------------------------------------------------------
    // Cycle step
    // -------------------------------------------------------------------------
    function void step(longint cycle, bit armed, bit rst_now);
      drift();
      if (eye_dirty) update_eye();
      if (armed) begin
        sample_commands(cycle);
        sample_main_reads(cycle);
        sample_wdata(cycle);
        dram.tick(cycle, rst_now);
        if (need_prea && !rst_now && cycle == quiet_until + PREA_SLACK) begin
          err($sformatf("cycle %0d: no PREA within %0d cycles of the end of the recovery at cycle %0d",
                        cycle, PREA_SLACK, quiet_until));
        end
      end
      track_cycle(cycle);
      drive(cycle + 1);
    endfunction

    function void sample_commands(longint cycle);
      int n_col = 0;
      int n_row = 0;
      int col_bank = -1;
      int row_bank = -1;
      bit col_bad_mix = 0;
      bit all_bank = 0;
      if (vif.cmd_valid == '0) return;

      for (int p = 0; p < NUM_PHASES; p++) begin
        cmd_e kind;
        if (!vif.cmd_valid[p]) continue;
        kind = vif.cmd_kind[p];
        if (kind == CMD_NOP) continue;
        if (kind inside {CMD_RD, CMD_RDA, CMD_WR, CMD_WRA}) begin
          n_col++;
          col_bank = vif.cmd_bank[p];
        end else begin
          n_row++;
          row_bank = vif.cmd_bank[p];
          if (kind inside {CMD_PREA, CMD_MRS}) all_bank = 1;
        end
      end
      if (n_col > 1 || n_row > 1) begin
        err($sformatf("cycle %0d: %0d column and %0d row-class commands, expected at most one of each",
                      cycle, n_col, n_row));
      end
      if (n_col == 1 && n_row == 1 && (all_bank || col_bank == row_bank)) begin
        err($sformatf("cycle %0d: column command to bank %0d beside a row-class command to %s", cycle,
                      col_bank, all_bank ? "every bank" : $sformatf("bank %0d", row_bank)));
      end

      for (int p = 0; p < NUM_PHASES; p++) begin
        cmd_e       kind;
        bit [575:0] rdata;
        bit         has_rdata;
        bit         client;
        int         probe;
        longint     t = 2 * cycle + p;
        if (!vif.cmd_valid[p]) continue;
        kind = vif.cmd_kind[p];
        if (kind == CMD_NOP) continue;

        if (cycle < quiet_until) begin
          err($sformatf("cycle %0d: %s bank %0d during the recovery after a core reset, expected no command before cycle %0d",
                        cycle, kind.name(), vif.cmd_bank[p], quiet_until));
        end
        if (need_prea) begin
          if (kind != CMD_PREA) begin
            err($sformatf("cycle %0d: first command after the recovery is %s bank %0d, expected PREA",
                          cycle, kind.name(), vif.cmd_bank[p]));
          end else begin
            tb_info(name, $sformatf("PREA at cycle %0d, %0d cycles after the end of the recovery", cycle,
                                    cycle - quiet_until));
          end
          need_prea = 0;
        end

        probe = vif.cmd_probe[p];
        if (probe > NUM_PROBE_SETS && kind inside {CMD_RD, CMD_RDA, CMD_WR, CMD_WRA}) begin
          err($sformatf("cycle %0d: %s with probe-tap set %0d, expected 0 to %0d", cycle, kind.name(), probe,
                        NUM_PROBE_SETS));
          probe = 0;
        end
        dram.command(t, kind, vif.cmd_bank[p], vif.cmd_row[p], vif.cmd_col[p], probe != 0, rdata, has_rdata);
        client = (probe == 0) && !maint_region(vif.cmd_bank[p], dram.open_row[vif.cmd_bank[p]]);
        if (kind inside {CMD_RD, CMD_RDA, CMD_WR, CMD_WRA}) begin
          bit write = kind inside {CMD_WR, CMD_WRA};
          longint start = t + (write ? dram.tm.t(TM_WL) : dram.tm.t(TM_RL));
          data_start[start] = 1;
          if (probe != 0) begin
            track_probe_edges(cycle, write, probe);
          end
          if (!client) round_access(cycle, write, probe, vif.cmd_bank[p], vif.cmd_col[p]);
          if (!client && quiet_from >= 0 && cycle >= quiet_from) begin
            quiet_error(cycle, $sformatf("maintenance %s bank %0d col %0d probe-tap set %0d", kind.name(),
                                         vif.cmd_bank[p], vif.cmd_col[p], probe), quiet_from);
          end
          bus_last_write = write;
          bus_last_valid = 1;
        end
        if (has_rdata) begin
          schedule_read(cycle, p, kind, vif.cmd_bank[p], vif.cmd_col[p], probe, client, rdata);
        end
        if (kind inside {CMD_WR, CMD_WRA}) begin
          write_rec_t rec;
          rec.main = (probe == 0);
          rec.bad = (probe == 0) ? '0 : bad_wr_set[probe-1];
          rec.client = client;
          rec.what = $sformatf("%s bank %0d col %0d", kind.name(), vif.cmd_bank[p], vif.cmd_col[p]);
          rec.probe_set = probe;
          rec.col = vif.cmd_col[p];
          wr_by_tck[t + dram.tm.t(TM_WL)] = rec;
          if (client) client_writes++;
          track_write(cycle, t, probe, client);
        end
      end
    endfunction

    function void schedule_read(longint cycle, int p, cmd_e kind, bit [3:0] bank, bit [4:0] col,
                                int probe, bit client, bit [575:0] burst);
      bit [DQ_BITS-1:0]   bad = (probe == 0) ? '0 : bad_rd_set[probe-1];
      bit [NUM_LANES-1:0] gate_bad = '0;
      bit [NUM_LANES-1:0] collide = '0;
      longint             base = cycle + (p + dram.tm.t(TM_RL)) / 2 + 2;
      longint             present[NUM_LANES];
      reads++;
      burst = apply_injection({bank, dram.open_row[bank], col}, burst);

      // Probe taps and gate are those at the command. A bit outside its eye
      // is inverted in every beat, and a lane at the wrong gate has beats 1,
      // 3, 5 and 7 complemented on top. Main taps are applied when the data
      // is on the bus (sample_main_reads).
      if (bad != '0) begin
        for (int w = 0; w < NUM_WORDS; w++) burst[72*w+:72] ^= bad;
      end
      for (int l = 0; l < NUM_LANES; l++) begin
        if (gate[l] == gate_skew[l]) continue;
        gate_bad[l] = 1;
        for (int w = 1; w < NUM_WORDS; w += 2) burst[72*w+8*l+:8] = ~burst[72*w+8*l+:8];
      end

      if (client) begin
        client_reads++;
        if (dram.pattern_mode) begin
          client_pattern_reads++;
          client_error(cycle, $sformatf("%s bank %0d col %0d served in read-pattern mode", kind.name(),
                                        bank, col));
        end
        if (gate_bad != '0) begin
          client_rd_errors++;
          client_error_bits += $countones(gate_bad) * 32;
          client_error(cycle, $sformatf("%s bank %0d col %0d with lanes %09b at the wrong gate", kind.name(), bank,
                                        col, gate_bad));
        end
      end

      for (int l = 0; l < NUM_LANES; l++) begin
        longint at = base + longint'(gate[l]);
        present[l] = at;
        if (!sched_valid.exists(at)) begin
          sched_valid[at] = '0;
          sched_data[at] = '0;
        end
        if (sched_valid[at][l]) collide[l] = 1;
        sched_valid[at][l] = 1;
        for (int w = 0; w < NUM_WORDS; w++) sched_data[at][72*w+8*l+:8] = burst[72*w+8*l+:8];
      end
      if (collide != '0) begin
        err($sformatf("cycle %0d: read of bank %0d col %0d lands on lanes %09b in the same cycle as an earlier read",
                      cycle, bank, col, collide));
      end
      if (probe == 0) begin
        main_read_t r;
        r.data_cycle = (2 * cycle + p + dram.tm.t(TM_RL)) / 2;
        r.present = present;
        r.client = client;
        r.kind = kind;
        r.bank = bank;
        r.col = col;
        r.readback = !client && maint_region(bank, dram.open_row[bank]);
        main_reads.push_back(r);
      end
      track_read(cycle, 2 * cycle + p, present, probe, client);
    endfunction

    // Main-tap reads whose data is on the bus in this cycle
    function void sample_main_reads(longint cycle);
      while (main_reads.size() != 0 && main_reads[0].data_cycle <= cycle) begin
        main_read_t       r = main_reads.pop_front();
        bit [DQ_BITS-1:0] bad = bad_rd_main;
        bit [575:0]       burst = '0;
        for (int l = 0; l < NUM_LANES; l++) begin
          if (!sched_data.exists(r.present[l])) continue;
          for (int w = 0; w < NUM_WORDS; w++) begin
            for (int i = 0; i < 8; i++) begin
              if (bad[8*l+i]) sched_data[r.present[l]][72*w+8*l+i] ^= 1'b1;
            end
            burst[72*w+8*l+:8] = sched_data[r.present[l]][72*w+8*l+:8];
          end
        end
        if (r.client && bad != '0) begin
          client_rd_errors++;
          client_error_bits += $countones(bad) * NUM_WORDS;
          client_error(cycle, $sformatf("%s bank %0d col %0d sampled with DQ %s outside the read eye", r.kind.name(),
                                        r.bank, r.col, bit_list(bad)));
        end
        if (r.readback) round_readback(cycle, r.col, burst);
      end
    endfunction

    function void client_error(longint cycle, string what);
      if (first_client_error == "") first_client_error = $sformatf("cycle %0d: %s", cycle, what);
    endfunction

    function void sample_wdata(longint cycle);
      longint     t;
      bit [575:0] data;
      if (!vif.wdata_valid) return;
      t = 2 * cycle + vif.wdata_phase;
      data = vif.wdata;
      writes++;
      if (wr_by_tck.exists(t)) begin
        write_rec_t       rec = wr_by_tck[t];
        bit [DQ_BITS-1:0] bad = rec.main ? bad_wr_main : rec.bad;
        if (!rec.client && rec.probe_set != 0) round_probe_write_data(cycle, rec.col, rec.probe_set, data);
        for (int w = 0; w < NUM_WORDS; w++) data[72*w+:72] ^= bad;
        if (rec.client && bad != '0) begin
          client_wr_errors++;
          client_error_bits += $countones(bad) * NUM_WORDS;
          client_error(cycle, $sformatf("%s launched with DQ %s outside the write eye", rec.what, bit_list(bad)));
        end
        wr_by_tck.delete(t);
      end
      dram.write_data(t, data, vif.wmask);
    endfunction

    function string bit_list(bit [DQ_BITS-1:0] bits);
      string s = "";
      for (int d = 0; d < DQ_BITS; d++) begin
        if (bits[d]) s = (s == "") ? $sformatf("%0d", d) : $sformatf("%s,%0d", s, d);
      end
      return s;
    endfunction

    function void drive(longint next_cycle);
      if (sched_valid.exists(next_cycle)) begin
        bit [575:0] junk = {18{$urandom}};
        bit [575:0] lanes = '0;
        for (int l = 0; l < NUM_LANES; l++) begin
          if (sched_valid[next_cycle][l]) begin
            for (int w = 0; w < NUM_WORDS; w++) lanes[72*w+8*l+:8] = 8'hFF;
          end
        end
        vif.rdata_valid <= sched_valid[next_cycle];
        vif.rdata <= (sched_data[next_cycle] & lanes) | (junk & ~lanes);
        sched_valid.delete(next_cycle);
        sched_data.delete(next_cycle);
      end else begin
        vif.rdata_valid <= '0;
      end
      // Drop write records whose data never came (cut by a core reset), and
      // data windows long past
      if (wr_by_tck.num() != 0) begin
        longint first;
        void'(wr_by_tck.first(first));
        if (first < 2 * next_cycle - 64) wr_by_tck.delete(first);
      end
      while (data_start.num() != 0) begin
        longint first;
        void'(data_start.first(first));
        if (first >= 2 * next_cycle - 16) break;
        data_start.delete(first);
      end
    endfunction

    function longint client_errors();
      return client_rd_errors + client_wr_errors + client_pattern_reads;
    endfunction

    function void final_check();
      if (sched_valid.size() != 0) begin
        err($sformatf("end of test with read data of %0d cycles still to be presented", sched_valid.size()));
      end
    endfunction
  endclass
