// =============================================================================
// tb_timing_model_pkg.sv : reference model of the DRAM command intervals
// =============================================================================

package tb_timing_model_pkg;
  import cou_pkg::*;

  // Time of a command that never happened, far enough back to pass any rule
  localparam int NEVER = -(1 << 28);
  localparam int BURST_TCK = 2;
  localparam int FAW_ACTS = 4;

  // ===========================================================================
  // Interval model
  // ===========================================================================
  // Keeps the tCK time of past commands and evaluates every rule of the
  // command timing table by formula.
  class timing_model;
    timing_t cfg;

    // Per bank
    bit      open          [ NUM_BANKS];
    row_t    row           [ NUM_BANKS];
    int      last_act      [ NUM_BANKS];
    int      last_pre      [ NUM_BANKS];
    int      auto_pre      [ NUM_BANKS];
    int      last_rd       [ NUM_BANKS];
    int      last_wr       [ NUM_BANKS];
    int      last_ref      [ NUM_BANKS];
    bit      owner_row     [ NUM_BANKS];

    // Per group and channel
    int      last_col_group[NUM_GROUPS];
    int      last_col;
    int      last_rd_any;
    int      last_wr_any;
    int      last_ref_any;
    int      acts          [         $];
    int      bursts        [         $];

    function new(timing_t cfg);
      this.cfg = cfg;
      reset();
    endfunction

    function void reset();
      for (int b = 0; b < NUM_BANKS; b++) begin
        open[b]     = 1'b0;
        row[b]      = '0;
        last_act[b] = NEVER;
        last_pre[b] = NEVER;
        auto_pre[b] = NEVER;
        last_rd[b]  = NEVER;
        last_wr[b]  = NEVER;
        last_ref[b] = NEVER;
        owner_row[b] = 1'b0;
      end
      for (int g = 0; g < NUM_GROUPS; g++) begin
        last_col_group[g] = NEVER;
      end
      last_col     = NEVER;
      last_rd_any  = NEVER;
      last_wr_any  = NEVER;
      last_ref_any = NEVER;
      acts.delete();
      bursts.delete();
    endfunction

    function timing_model copy();
      timing_model other;
      other                = new(cfg);
      other.open           = open;
      other.row            = row;
      other.last_act       = last_act;
      other.last_pre       = last_pre;
      other.auto_pre       = auto_pre;
      other.last_rd        = last_rd;
      other.last_wr        = last_wr;
      other.last_ref       = last_ref;
      other.owner_row      = owner_row;
      other.last_col_group = last_col_group;
      other.last_col       = last_col;
      other.last_rd_any    = last_rd_any;
      other.last_wr_any    = last_wr_any;
      other.last_ref_any   = last_ref_any;
      other.acts           = acts;
      other.bursts         = bursts;
      return other;
    endfunction

    // -------------------------------------------------------------------------
    // Rules
    // -------------------------------------------------------------------------
    function int write_recovery();
      return int'(cfg.wl) + 2 + int'(cfg.t_wr);
    endfunction

    function int group_of(int bank);
      return bank / (NUM_BANKS / NUM_GROUPS);
    endfunction

    function bit bus_free(int start);
      foreach (bursts[i]) begin
        if ((start < bursts[i] + BURST_TCK) && (bursts[i] < start + BURST_TCK)) begin
          return 1'b0;
        end
      end
      return 1'b1;
    endfunction

    // Closed and precharged: tRP after PRE, PREA or the implied precharge,
    // tRC after its ACT, tRFCpb after its REFPB
    function bit bank_idle(int b, int ts);
      return !open[b]
          && (ts >= last_act[b] + int'(cfg.t_rc))
          && (ts >= last_pre[b] + int'(cfg.t_rp))
          && (ts >= auto_pre[b] + int'(cfg.t_rp))
          && (ts >= last_ref[b] + int'(cfg.t_rfcpb));
    endfunction

    function bit precharge_allowed(int b, int ts);
      return (ts >= last_act[b] + int'(cfg.t_ras))
          && (ts >= last_rd[b] + int'(cfg.t_rtp))
          && (ts >= last_wr[b] + write_recovery())
          && (ts >= last_ref[b] + int'(cfg.t_rfcpb));
    endfunction

    // Time of the implied precharge of RDA or WRA, called once the command
    // is recorded. An earlier WR can still hold it back after an RDA.
    function int earliest_precharge(int b);
      int at;
      at = last_act[b] + int'(cfg.t_ras);
      if (last_rd[b] + int'(cfg.t_rtp) > at) at = last_rd[b] + int'(cfg.t_rtp);
      if (last_wr[b] + write_recovery() > at) at = last_wr[b] + write_recovery();
      return at;
    endfunction

    function bit column_allowed(int b, int ts);
      return open[b]
          && (ts >= last_ref[b] + int'(cfg.t_rfcpb))
          && (ts >= last_col + int'(cfg.t_ccds))
          && (ts >= last_col_group[group_of(b)] + int'(cfg.t_ccdl));
    endfunction

    function bit legal(cmd_e kind, int b, int ts);
      case (kind)
        CMD_ACT: begin
          if (!bank_idle(b, ts)) return 1'b0;
          for (int x = 0; x < NUM_BANKS; x++) begin
            if (x == b) continue;
            if (ts < last_act[x] + int'(cfg.t_rrds)) return 1'b0;
            if ((group_of(x) == group_of(b)) && (ts < last_act[x] + int'(cfg.t_rrdl))) begin
              return 1'b0;
            end
          end
          if ((acts.size() >= FAW_ACTS)
              && (ts < acts[acts.size()-FAW_ACTS] + int'(cfg.t_faw))) begin
            return 1'b0;
          end
          return 1'b1;
        end
        CMD_PRE: begin
          return open[b] && precharge_allowed(b, ts);
        end
        CMD_PREA: begin
          // RDA and WRA close a bank for RD, WR and PRE only, so for PREA the
          // bank stays open until its implied precharge
          for (int x = 0; x < NUM_BANKS; x++) begin
            if (ts < last_ref[x] + int'(cfg.t_rfcpb)) return 1'b0;
            if ((open[x] || (ts < auto_pre[x])) && !precharge_allowed(x, ts)) return 1'b0;
          end
          return 1'b1;
        end
        CMD_RD, CMD_RDA: begin
          return column_allowed(b, ts) && (ts >= last_act[b] + int'(cfg.t_rcdrd)) &&
              (ts >= last_wr_any + int'(cfg.wl) + 2 + int'(cfg.t_wtr)) &&
              bus_free(ts + int'(cfg.rl));
        end
        CMD_WR, CMD_WRA: begin
          return column_allowed(b, ts) && (ts >= last_act[b] + int'(cfg.t_rcdwr)) &&
              (ts >= last_rd_any + int'(cfg.t_rtw)) && bus_free(ts + int'(cfg.wl));
        end
        CMD_REFPB: begin
          return bank_idle(b, ts) && (ts >= last_ref_any + int'(cfg.t_rrefd));
        end
        CMD_MRS: begin
          for (int x = 0; x < NUM_BANKS; x++) begin
            if (!bank_idle(x, ts)) return 1'b0;
          end
          return 1'b1;
        end
        default: return 1'b0;
      endcase
    endfunction

    // Only the path that opened a bank may use or precharge it
    function bit legal_path(cmd_e kind, int b, int ts, bit row_path);
      if ((kind inside {CMD_PRE, CMD_RD, CMD_RDA, CMD_WR, CMD_WRA}) && (owner_row[b] != row_path)) begin
        return 1'b0;
      end
      return legal(kind, b, ts);
    endfunction

    // -------------------------------------------------------------------------
    // Command effects
    // -------------------------------------------------------------------------
    function void commit(cmd_e kind, int b, row_t row_addr, int ts, bit row_path = 1'b0);
      case (kind)
        CMD_ACT: begin
          owner_row[b] = row_path;
          open[b]     = 1'b1;
          row[b]      = row_addr;
          last_act[b] = ts;
          acts.push_back(ts);
          if (acts.size() > FAW_ACTS) void'(acts.pop_front());
        end
        CMD_PRE: begin
          open[b]     = 1'b0;
          last_pre[b] = ts;
        end
        CMD_PREA: begin
          for (int x = 0; x < NUM_BANKS; x++) begin
            open[x]     = 1'b0;
            last_pre[x] = ts;
          end
        end
        CMD_RD, CMD_RDA: begin
          last_rd[b]                  = ts;
          last_rd_any                 = ts;
          last_col                    = ts;
          last_col_group[group_of(b)] = ts;
          bursts.push_back(ts + int'(cfg.rl));
          if (kind == CMD_RDA) begin
            open[b]     = 1'b0;
            auto_pre[b] = earliest_precharge(b);
          end
        end
        CMD_WR, CMD_WRA: begin
          last_wr[b]                  = ts;
          last_wr_any                 = ts;
          last_col                    = ts;
          last_col_group[group_of(b)] = ts;
          bursts.push_back(ts + int'(cfg.wl));
          if (kind == CMD_WRA) begin
            open[b]     = 1'b0;
            auto_pre[b] = earliest_precharge(b);
          end
        end
        CMD_REFPB: begin
          last_ref[b]  = ts;
          last_ref_any = ts;
        end
        default: begin
        end
      endcase

      // Bursts that ended before this command can overlap nothing later
      while ((bursts.size() > 0) && (bursts[0] + BURST_TCK <= ts)) void'(bursts.pop_front());
    endfunction
  endclass

endpackage
