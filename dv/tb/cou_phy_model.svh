// =============================================================================
// cou_phy_model.svh : PHY model of one pseudo-channel
// =============================================================================

  class cou_phy_model;
    virtual cou_phy_bus_if vif;
    int                    pc;
    string                 name;
    cou_dram_model         dram;

    // Control state from the PHY control port
    bit [2:0]              gate[NUM_LANES];
    bit [5:0]              rd_main[DQ_BITS];
    bit [5:0]              rd_probe[DQ_BITS];
    bit [5:0]              wr_main[DQ_BITS];
    bit [5:0]              wr_probe[DQ_BITS];
    bit [5:0]              vref;

    // True device and board behavior
    int                    gate_skew[NUM_LANES];
    int                    rd_center[DQ_BITS];
    int                    wr_center[DQ_BITS];
    int                    vref_opt[DQ_BITS];
    int                    eye_half_width = 8;
    int                    vref_taps_per_code = 4;
    int                    write_half_width = 8;
    bit                    ctl_range_check = 1;

    // Bits sampled outside the eye, recomputed on any change
    bit [DQ_BITS-1:0]       bad_rd_main;
    bit [DQ_BITS-1:0]       bad_rd_probe;
    bit [DQ_BITS-1:0]       bad_wr_main;
    bit [DQ_BITS-1:0]       bad_wr_probe;
    bit                    eye_dirty = 1;

    // Read lanes waiting to be presented, by cycle
    bit [575:0]            sched_data[longint];
    bit [8:0]              sched_valid[longint];

    // Writes waiting for their data, by tck, holding the probe flag
    bit                    wr_probe_by_tck[longint];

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

    function new(int pc, virtual cou_phy_bus_if vif, cou_dram_model dram);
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
        rd_probe[d] = 32;
        wr_main[d] = 32;
        wr_probe[d] = 32;
        rd_center[d] = 32;
        wr_center[d] = 32;
        vref_opt[d] = 32;
      end
      vref = 32;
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

    function void set_read_center(int d, int c);
      rd_center[d] = c;
      eye_dirty = 1;
    endfunction

    function void set_write_center(int d, int c);
      wr_center[d] = c;
      eye_dirty = 1;
    endfunction

    function void set_vref_opt(int d, int v);
      vref_opt[d] = v;
      eye_dirty = 1;
    endfunction

    function void randomize_skews(int max_gate, int center_spread, int vref_spread);
      for (int l = 0; l < NUM_LANES; l++) gate_skew[l] = $urandom_range(max_gate);
      for (int d = 0; d < DQ_BITS; d++) begin
        rd_center[d] = 32 - center_spread + $urandom_range(2 * center_spread);
        wr_center[d] = 32 - center_spread + $urandom_range(2 * center_spread);
        vref_opt[d] = 32 - vref_spread + $urandom_range(2 * vref_spread);
      end
      eye_dirty = 1;
    endfunction

    function int abs_int(int x);
      return (x < 0) ? -x : x;
    endfunction

    function bit read_ok(int d, int tap);
      int half = eye_half_width - abs_int(int'(vref) - vref_opt[d]) / vref_taps_per_code;
      return abs_int(tap - rd_center[d]) <= half;
    endfunction

    function bit write_ok(int d, int tap);
      return abs_int(tap - wr_center[d]) <= write_half_width;
    endfunction

    function void update_eye();
      for (int d = 0; d < DQ_BITS; d++) begin
        bad_rd_main[d] = !read_ok(d, rd_main[d]);
        bad_rd_probe[d] = !read_ok(d, rd_probe[d]);
        bad_wr_main[d] = !write_ok(d, wr_main[d]);
        bad_wr_probe[d] = !write_ok(d, wr_probe[d]);
      end
      eye_dirty = 0;
    endfunction

    // -------------------------------------------------------------------------
    // PHY control port
    // -------------------------------------------------------------------------
    function void apply_ctl(phyctl_sel_e sel, int index, int value, longint cycle);
      bit range_bad = 0;
      case (sel)
        PHYCTL_GATE: begin
          range_bad = (index >= NUM_LANES) || (value > 7);
          if (index < NUM_LANES) gate[index] = 3'(value);
        end
        PHYCTL_RD_MAIN, PHYCTL_RD_PROBE, PHYCTL_WR_MAIN, PHYCTL_WR_PROBE: begin
          range_bad = (index >= DQ_BITS) || (value > 63);
          if (index < DQ_BITS) begin
            case (sel)
              PHYCTL_RD_MAIN:  rd_main[index] = 6'(value);
              PHYCTL_RD_PROBE: rd_probe[index] = 6'(value);
              PHYCTL_WR_MAIN:  wr_main[index] = 6'(value);
              default:         wr_probe[index] = 6'(value);
            endcase
          end
        end
        PHYCTL_VREF: begin
          range_bad = (value > 63);
          vref = 6'(value);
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
    endfunction

    // -------------------------------------------------------------------------
    // Cycle step
    // -------------------------------------------------------------------------
    function void step(longint cycle, bit armed, bit rst_now);
      if (eye_dirty) update_eye();
      if (armed) begin
        sample_commands(cycle);
        sample_wdata(cycle);
        dram.tick(cycle, rst_now);
        if (need_prea && !rst_now && cycle == quiet_until + PREA_SLACK) begin
          err($sformatf("cycle %0d: no PREA within %0d cycles of the end of the recovery at cycle %0d",
                        cycle, PREA_SLACK, quiet_until));
        end
      end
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

        dram.command(t, kind, vif.cmd_bank[p], vif.cmd_row[p], vif.cmd_col[p], vif.cmd_probe[p], rdata,
                     has_rdata);
        if (has_rdata) schedule_read(cycle, p, kind, vif.cmd_bank[p], vif.cmd_col[p],
                                     vif.cmd_probe[p], rdata);
        if (kind inside {CMD_WR, CMD_WRA}) begin
          wr_probe_by_tck[t + dram.tm.t(TM_WL)] = vif.cmd_probe[p];
        end
      end
    endfunction

    function void schedule_read(longint cycle, int p, cmd_e kind, bit [3:0] bank, bit [4:0] col,
                                bit probe, bit [575:0] burst);
      bit [DQ_BITS-1:0] bad = probe ? bad_rd_probe : bad_rd_main;
      bit [NUM_LANES-1:0] collide = '0;
      longint base = cycle + (p + dram.tm.t(TM_RL)) / 2 + 2;
      reads++;
      burst = apply_injection({bank, dram.open_row[bank], col}, burst);

      // Eye: a bit sampled outside its eye is inverted in every beat
      if (bad != '0) begin
        for (int w = 0; w < NUM_WORDS; w++) burst[72*w+:72] ^= bad;
      end

      for (int l = 0; l < NUM_LANES; l++) begin
        longint at = base + longint'(gate[l]);
        bit [575:0] lane_data = burst;
        if (gate[l] != gate_skew[l]) begin
          for (int w = 0; w < NUM_WORDS; w++) lane_data[72*w+8*l+:8] = ~lane_data[72*w+8*l+:8];
        end
        if (!sched_valid.exists(at)) begin
          sched_valid[at] = '0;
          sched_data[at] = '0;
        end
        if (sched_valid[at][l]) collide[l] = 1;
        sched_valid[at][l] = 1;
        for (int w = 0; w < NUM_WORDS; w++) sched_data[at][72*w+8*l+:8] = lane_data[72*w+8*l+:8];
      end
      if (collide != '0) begin
        err($sformatf("cycle %0d: read of bank %0d col %0d lands on lanes %09b in the same cycle as an earlier read",
                      cycle, bank, col, collide));
      end
    endfunction

    function void sample_wdata(longint cycle);
      longint     t;
      bit [575:0] data;
      bit [DQ_BITS-1:0] bad;
      if (!vif.wdata_valid) return;
      t = 2 * cycle + vif.wdata_phase;
      data = vif.wdata;
      writes++;
      if (wr_probe_by_tck.exists(t)) begin
        bad = wr_probe_by_tck[t] ? bad_wr_probe : bad_wr_main;
        wr_probe_by_tck.delete(t);
      end else begin
        bad = bad_wr_main;
      end
      if (bad != '0) begin
        for (int w = 0; w < NUM_WORDS; w++) data[72*w+:72] ^= bad;
      end
      dram.write_data(t, data, vif.wmask);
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
      // Drop probe flags of writes whose data never came (cut by a core reset)
      if (wr_probe_by_tck.num() != 0) begin
        longint first;
        void'(wr_probe_by_tck.first(first));
        if (first < 2 * next_cycle - 64) wr_probe_by_tck.delete(first);
      end
    endfunction

    function void final_check();
      if (sched_valid.size() != 0) begin
        err($sformatf("end of test with read data of %0d cycles still to be presented", sched_valid.size()));
      end
    endfunction
  endclass
