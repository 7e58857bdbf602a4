// =============================================================================
// tb_maint.sv : training and drift tracking testbench with an eye model
// =============================================================================

module tb_maint;
  import cou_pkg::*;
  import cou_maint_pkg::phyctl_t;
  import tb_maint_eye_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================
  localparam int CLK_HALF = 5;
  localparam int TRAIN_BOUND = 160000;
  localparam int READ_HALF = 8;
  localparam int VREF_PER_TAP = 4;
  localparam int WRITE_HALF = 8;
  localparam int READ_LATENCY = 22;
  localparam int WRITE_LAUNCH = 6;
  localparam int REFRESH_EVERY = 4157;
  localparam int SHADOW_CYCLES = 150;
  localparam int DRIFT_CYCLES = 5330;
  localparam int SETS = NUM_PROBE_SETS;
  localparam int READBACK_GAP = 48;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  logic   clk;
  logic   rst_n;
  longint cycle;

  initial begin
    clk = 1'b0;
    forever #CLK_HALF clk = ~clk;
  end

  logic                                            train_start;
  logic        [DRIFT_PERIOD_W-1:0]                drift_period;
  logic        [DRIFT_BUDGET_W-1:0]                drift_budget;
  logic        [        NUM_PC-1:0][NUM_BANKS-1:0] col_pending;
  logic        [        NUM_PC-1:0][ NUM_VBAS-1:0] row_owned;
  logic        [        NUM_PC-1:0]                rd_inflight;
  logic        [        NUM_PC-1:0]                wr_inflight;
  logic        [        NUM_PC-1:0]                shadow;
  logic        [        NUM_PC-1:0]                req_valid;
  req_t        [        NUM_PC-1:0]                req;
  logic        [        NUM_PC-1:0]                req_grant;
  logic        [        NUM_PC-1:0]                grant_en;
  logic        [        NUM_PC-1:0]                train_active;
  logic        [        NUM_PC-1:0]                wb_valid;
  wb_slot_t    [        NUM_PC-1:0]                wb_slot;
  axi_data_t   [        NUM_PC-1:0]                wb_data;
  axi_strb_t   [        NUM_PC-1:0]                wb_strb;
  logic        [        NUM_PC-1:0]                wb_ready;
  logic        [        NUM_PC-1:0]                wb_free_valid;
  wb_slot_t    [        NUM_PC-1:0]                wb_free_slot;
  logic        [        NUM_PC-1:0]                maint_valid;
  phy_data_t   [        NUM_PC-1:0]                maint_data;
  rb_slot_t    [        NUM_PC-1:0]                maint_slot;
  logic        [        NUM_PC-1:0][NUM_PHASES-1:0] cmd_valid;
  cmd_e        [        NUM_PC-1:0][NUM_PHASES-1:0] cmd_kind;
  logic        [        NUM_PC-1:0][NUM_PHASES-1:0] hold_rd_next;
  logic        [        NUM_PC-1:0][NUM_PHASES-1:0] hold_wr_next;
  row_cmd_t    [        NUM_PC-1:0]                mrs_cmd;
  logic        [        NUM_PC-1:0]                mrs_grant;
  logic        [        NUM_PC-1:0]                mrs_en;
  logic        [        NUM_PC-1:0][NUM_BANKS-1:0] bank_close;
  logic                                            sw_valid;
  logic                                            sw_pc;
  phyctl_sel_e                                     sw_sel;
  logic        [PHYCTL_INDEX_W-1:0]                sw_index;
  logic        [PHYCTL_VALUE_W-1:0]                sw_value;
  logic                                            phy_valid;
  logic                                            phy_pc;
  phyctl_sel_e                                     phy_sel;
  logic        [PHYCTL_INDEX_W-1:0]                phy_index;
  logic        [PHYCTL_VALUE_W-1:0]                phy_value;
  logic                                            init_done;
  logic                                            train_busy;
  logic                                            train_error;
  logic        [              31:0]                train_info;
  logic                                            res_req;
  logic        [               7:0]                res_addr;
  logic        [              31:0]                res_data;
  logic                                            update_inc;
  logic                                            probe_inc;

  // A read-back waits for its grant until readback_gap cycles after the
  // read-back granted before it, so the result of one read-back returns
  // while the next is still requested
  logic   [NUM_PC-1:0] readback_wait;
  int                  readback_gap = 0;
  longint              last_readback_grant[NUM_PC];

  for (genvar pc = 0; pc < NUM_PC; pc++) begin : g_grant
    assign readback_wait[pc] = (readback_gap != 0) && init_done && !req[pc].write
                               && (req[pc].probe == cou_maint_pkg::PROBE_MAIN)
                               && (cycle - last_readback_grant[pc] < longint'(readback_gap));
    assign req_grant[pc] = req_valid[pc] && grant_en[pc] && !readback_wait[pc];
  end

  for (genvar pc = 0; pc < NUM_PC; pc++) begin : g_mrs
    assign mrs_grant[pc] = mrs_cmd[pc].valid && mrs_en[pc];
  end

  cou_maint dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_train_start     (train_start),
      .i_ready           (1'b1),
      .i_drift_period    (drift_period),
      .i_drift_budget    (drift_budget),
      .i_rl              (8'd14),
      .i_wl              (8'd10),
      .i_rtw             (8'd8),
      .i_wtr             (8'd8),
      .i_col_pending     (col_pending),
      .i_row_owned       (row_owned),
      .i_rd_inflight     (rd_inflight),
      .i_wr_inflight     (wr_inflight),
      .i_shadow          (shadow),
      .o_req_valid       (req_valid),
      .o_req             (req),
      .i_req_grant       (req_grant),
      .o_train_active    (train_active),
      .o_wb_valid        (wb_valid),
      .o_wb_slot         (wb_slot),
      .o_wb_data         (wb_data),
      .o_wb_strb         (wb_strb),
      .i_wb_ready        (wb_ready),
      .i_wb_free_valid   (wb_free_valid),
      .i_wb_free_slot    (wb_free_slot),
      .i_maint_valid     (maint_valid),
      .i_maint_data      (maint_data),
      .i_maint_slot      (maint_slot),
      .i_cmd_valid       (cmd_valid),
      .i_cmd_kind        (cmd_kind),
      .o_hold_rd_next    (hold_rd_next),
      .o_hold_wr_next    (hold_wr_next),
      .o_mrs_cmd         (mrs_cmd),
      .i_mrs_grant       (mrs_grant),
      .o_bank_close      (bank_close),
      .i_sw_phyctl_valid (sw_valid),
      .i_sw_phyctl_pc    (sw_pc),
      .i_sw_phyctl_sel   (sw_sel),
      .i_sw_phyctl_index (sw_index),
      .i_sw_phyctl_value (sw_value),
      .o_phyctl_valid    (phy_valid),
      .o_phyctl_pc       (phy_pc),
      .o_phyctl_sel      (phy_sel),
      .o_phyctl_index    (phy_index),
      .o_phyctl_value    (phy_value),
      .o_init_done       (init_done),
      .o_train_busy      (train_busy),
      .o_train_error     (train_error),
      .o_train_info      (train_info),
      .i_res_req         (res_req),
      .i_res_addr        (res_addr),
      .o_res_data        (res_data),
      .o_drift_update_inc(update_inc),
      .o_drift_probe_inc (probe_inc)
  );

  // ===========================================================================
  // Eye model state
  // ===========================================================================
  int             skew               [NUM_PC] [LANES];
  int             rd_centre          [NUM_PC] [ BITS];
  int             wr_centre          [NUM_PC] [ BITS];
  int             vref_opt           [NUM_PC] [ BITS];
  int             rd_dir             [NUM_PC] [ BITS];
  int             wr_dir             [NUM_PC] [ BITS];
  bit             no_eye             [NUM_PC] [ BITS];

  int             gate               [NUM_PC] [LANES];
  int             rd_main            [NUM_PC] [ BITS];
  int             rd_shadow          [NUM_PC] [ BITS];
  int             rd_prb             [NUM_PC] [SETS] [BITS];
  int             wr_main            [NUM_PC] [ BITS];
  int             wr_shadow          [NUM_PC] [ BITS];
  int             wr_prb             [NUM_PC] [SETS] [BITS];
  int             vref               [NUM_PC];
  bit             pmode              [NUM_PC];
  bit     [ 12:0] seed               [NUM_PC];

  bit     [575:0] mem                [NUM_PC] [   64];
  bit     [511:0] wbuf               [NUM_PC] [   64];

  // Knobs set by the tests
  int             load_pct = 0;
  bit             drift_on = 0;
  bit             check_track = 0;
  int             track_limit = 2;
  bit             grant_all = 0;

  // Results
  int             errors = 0;
  longint         data_errors = 0;
  longint         maint_bursts       [NUM_PC];
  longint         updates_seen = 0;
  longint         probes_dut = 0;
  longint         updates_dut = 0;
  int             worst_lag = 0;
  longint         client_bursts = 0;
  longint         held_cycles = 0;
  longint         commits = 0;
  longint         reordered = 0;

  // Drift rounds per pseudo-channel: a probe tap write after a quiet gap
  // starts a round
  localparam int ROUND_GAP = 200;
  longint         last_probe_write   [NUM_PC];
  longint         round_starts       [NUM_PC] [$];

  function automatic void fail(string msg);
    errors++;
    if (errors < 20) $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  function automatic int read_half(int pc, int d, int v);
    if (no_eye[pc][d]) return -1;
    return READ_HALF - iabs(v - vref_opt[pc][d]) / VREF_PER_TAP;
  endfunction

  function automatic bit read_ok(int pc, int d, int tap);
    return iabs(tap - rd_centre[pc][d]) <= read_half(pc, d, vref[pc]);
  endfunction

  function automatic bit write_ok(int pc, int d, int tap);
    return iabs(tap - wr_centre[pc][d]) <= WRITE_HALF;
  endfunction

  // ===========================================================================
  // Back-end model: command pipe, returns and in-flight state
  // ===========================================================================
  typedef struct {
    bit     write;
    int     col;
    int     probe;
    int     slot;
    longint at;
  } cmd_t;

  typedef struct {
    longint     at;
    bit [575:0] data;
    int         slot;
  } ret_t;

  typedef struct {
    longint at;
    int     slot;
  } launch_t;

  cmd_t    pipe        [NUM_PC] [$];
  ret_t    returns     [NUM_PC] [$];
  launch_t launches    [NUM_PC] [$];
  longint  client_until[NUM_PC];
  longint  row_until   [NUM_PC];
  longint  train_grant_at;
  bit      client_write[NUM_PC];
  longint  last_issue  [NUM_PC];

  function automatic bit [575:0] sample_read(int pc, int col, int probe);
    bit [575:0] b;
    b = pmode[pc] ? pattern_burst(seed[pc]) : mem[pc][col];
    for (int d = 0; d < BITS; d++) begin
      if (!read_ok(pc, d, (probe != 0) ? rd_prb[pc][probe-1][d] : rd_main[pc][d])) begin
        for (int w = 0; w < WORDS; w++) b[72*w+d] = ~b[72*w+d];
      end
    end
    for (int l = 0; l < LANES; l++) begin
      if (gate[pc][l] != skew[pc][l]) begin
        for (int w = 1; w < WORDS; w += 2) b[72*w+8*l+:8] = ~b[72*w+8*l+:8];
      end
    end
    return b;
  endfunction

  function automatic void issue(int pc, cmd_t c);
    bit [575:0] b;
    longint at;
    if (c.write) begin
      b = encode(wbuf[pc][c.slot]);
      for (int d = 0; d < BITS; d++) begin
        if (!write_ok(pc, d, (c.probe != 0) ? wr_prb[pc][c.probe-1][d] : wr_main[pc][d])) begin
          for (int w = 0; w < WORDS; w++) b[72*w+d] = ~b[72*w+d];
        end
      end
      mem[pc][c.col] = b;
      launches[pc].push_back('{at: cycle + WRITE_LAUNCH, slot: c.slot});
    end else begin
      // Reads return out of order, as the column scheduler may issue them,
      // so the tracker must match each result by its slot
      at = cycle + READ_LATENCY + $urandom_range(12);
      returns[pc].push_back('{at: at, data: sample_read(pc, c.col, c.probe), slot: c.slot});
    end
  endfunction

  // Bank of each maintenance access. Drift probes and read-backs go to bank
  // A of VBA 7 for probe-tap sets 1 and 3 and to bank B for sets 2 and 4,
  // the read-backs by the set of their column. Training uses bank A, except
  // for its last write of P to column 0 of both banks.
  function automatic void check_bank(int pc, bit write, int bank, int col, int probe);
    int set;
    int want;
    if (train_busy) begin
      if (bank != 11 && !(write && col == 0)) begin
        fail($sformatf("pc%0d: training access to bank %0d column %0d", pc, bank, col));
      end
      return;
    end
    set  = (probe != 0) ? probe : col - 15;
    want = (set % 2 == 1) ? 11 : 15;
    if (set < 1 || set > 4) begin
      fail($sformatf("pc%0d: drift access to column %0d with probe-tap set %0d", pc, col, probe));
    end else if (bank != want) begin
      fail($sformatf("pc%0d: drift access of set %0d to bank %0d, expected %0d", pc, set, bank, want));
    end
  endfunction

  // Earliest return due by now, -1 when none
  function automatic int due_return(int pc);
    int pick = -1;
    for (int i = 0; i < returns[pc].size(); i++) begin
      if (returns[pc][i].at <= cycle && (pick < 0 || returns[pc][i].at < returns[pc][pick].at)) pick = i;
    end
    return pick;
  endfunction

  function automatic bit busy(int pc);
    return returns[pc].size() != 0 || launches[pc].size() != 0 || client_until[pc] > cycle;
  endfunction

  // ===========================================================================
  // Cycle model
  // ===========================================================================
  always @(posedge clk) begin
    cmd_t c;
    cycle <= cycle + 1;
    if (!rst_n) begin
      for (int pc = 0; pc < NUM_PC; pc++) begin
        pipe[pc].delete();
        returns[pc].delete();
        launches[pc].delete();
        client_until[pc] = 0;
        row_until[pc]    = 0;
        last_readback_grant[pc] = 0;
      end
      train_grant_at = 0;
      maint_valid   <= '0;
      cmd_valid     <= '0;
      wb_free_valid <= '0;
      wb_ready      <= '0;
      grant_en      <= '0;
      mrs_en        <= '0;
      rd_inflight   <= '0;
      wr_inflight   <= '0;
      col_pending   <= '0;
      row_owned     <= '0;
    end else begin
      for (int pc = 0; pc < NUM_PC; pc++) begin
        cmd_valid[pc] <= '0;

        // Maintenance requests
        if (req_grant[pc]) begin
          if (train_busy && row_owned != '0) begin
            fail($sformatf("training request on pc%0d while a row sequence owns a VBA", pc));
          end
          if (train_busy && train_grant_at == 0) train_grant_at = cycle;
          if (!req[pc].write && req[pc].probe == cou_maint_pkg::PROBE_MAIN) last_readback_grant[pc] = cycle;
          // Bank B columns sit 32 above those of bank A in the model's memory
          c.write = req[pc].write;
          c.col   = int'(req[pc].col) + ((req[pc].bank == 4'd15) ? 32 : 0);
          c.probe = req[pc].probe;
          c.slot  = req[pc].write ? int'(req[pc].slot[5:0]) : int'(req[pc].slot[RB_SLOT_W-1:0]);
          c.at    = cycle + 3 + $urandom_range(6);
          if (pipe[pc].size() != 0 && pipe[pc][$].at >= c.at) c.at = pipe[pc][$].at + 1;
          if (!(req[pc].bank inside {4'd11, 4'd15}) || req[pc].row_addr != '1 || req[pc].row) begin
            fail("maintenance request outside the maintenance region");
          end
          check_bank(pc, req[pc].write, int'(req[pc].bank), int'(req[pc].col), int'(req[pc].probe));
          if (req[pc].write && req[pc].slot[8:6] != 3'd4)
            fail("write slot outside the maintenance region");
          pipe[pc].push_back(c);
          maint_bursts[pc]++;
        end
        if (wb_valid[pc] && wb_ready[pc]) begin
          wbuf[pc][wb_slot[pc][5:0]] = wb_data[pc];
          if (wb_strb[pc] != '1) fail("maintenance write with partial strobes");
        end

        // Commands issue in order
        while (pipe[pc].size() != 0 && pipe[pc][0].at <= cycle) begin
          c = pipe[pc].pop_front();
          issue(pc, c);
          cmd_valid[pc][0] <= 1'b1;
          cmd_kind[pc][0]  <= c.write ? CMD_WR : CMD_RD;
        end

        // Read data and write launches
        maint_valid[pc] <= 1'b0;
        begin
          int pick;
          pick = due_return(pc);
          if (pick >= 0) begin
            if (pick != 0) reordered++;
            maint_valid[pc] <= 1'b1;
            maint_data[pc]  <= returns[pc][pick].data;
            maint_slot[pc]  <= rb_slot_t'(returns[pc][pick].slot);
            returns[pc].delete(pick);
          end
        end
        wb_free_valid[pc] <= 1'b0;
        if (launches[pc].size() != 0 && launches[pc][0].at <= cycle) begin
          wb_free_valid[pc] <= 1'b1;
          wb_free_slot[pc]  <= wb_slot_t'(256 + launches[pc][0].slot);
          void'(launches[pc].pop_front());
        end

        // Mode register writes need every bank idle
        if (mrs_grant[pc]) begin
          if (pipe[pc].size() != 0 || returns[pc].size() != 0 || launches[pc].size() != 0) begin
            fail("MRS with a maintenance access outstanding");
          end
          pmode[pc] = mrs_cmd[pc].row[0];
          seed[pc]  = mrs_cmd[pc].row[13:1];
          if (mrs_cmd[pc].bank != 4'd15) fail("MRS to another mode register");
          if (bank_close[pc] != '1) fail("MRS offered without a request to close every bank");
        end

        // Client bursts, stopped while admission is held
        if (client_until[pc] <= cycle && !train_active[pc] && $urandom_range(99) < load_pct) begin
          client_until[pc] = cycle + 1 + $urandom_range(20);
          client_write[pc] = $urandom_range(1);
          client_bursts++;
          for (int d = 0; d < BITS; d++) begin
            if (client_write[pc] ? !write_ok(
                    pc, d, wr_main[pc][d]
                ) : !read_ok(
                    pc, d, rd_main[pc][d]
                )) begin
              data_errors++;
            end
          end
        end
        if (train_active[pc] && client_until[pc] > cycle + 40) client_until[pc] = cycle + 40;

        // Refresh shadows
        shadow[pc] <= ((cycle + 1000 * pc) % REFRESH_EVERY) < SHADOW_CYCLES;

        // Random handshakes
        grant_en[pc] <= grant_all || ($urandom_range(3) != 0);
        wb_ready[pc] <= $urandom_range(1);
        mrs_en[pc]      <= pipe[pc].size() == 0 && returns[pc].size() == 0 && launches[pc].size() == 0
                           && $urandom_range(
            1
        );
        rd_inflight[pc] <= (returns[pc].size() != 0) || (client_until[pc] > cycle + 1 && !client_write[pc]);
        wr_inflight[pc] <= (launches[pc].size() != 0) || (client_until[pc] > cycle + 1 && client_write[pc]);
        col_pending[pc] <= (client_until[pc] > cycle + 1) ? 16'h0001 : '0;
        row_owned[pc]   <= (row_until[pc] > cycle + 1) ? 8'h04 : '0;
      end

      // PHY control takes effect for commands after this cycle
      if (phy_valid) apply_phyctl();
      if (update_inc) updates_dut++;
      if (train_busy && (train_error || train_info[16] || init_done)) begin
        fail("training status not cleared while training runs");
      end
      if (check_track && train_active != '0) held_cycles++;
      if (probe_inc) probes_dut++;
    end
  end

  function automatic void apply_phyctl();
    int pc = int'(phy_pc);
    int i = int'(phy_index);
    int v = int'(phy_value);
    case (phy_sel)
      PHYCTL_GATE: if (i < LANES) gate[pc][i] = v;
 else fail("gate index out of range");
      PHYCTL_RD_MAIN, PHYCTL_WR_MAIN: begin
        if (i >= BITS || v >= TAPS) begin
          fail("tap update out of range");
        end else if (phy_sel == PHYCTL_RD_MAIN) begin
          if (init_done && iabs(v - rd_main[pc][i]) > 1) fail("read shadow tap more than one from the main tap");
          if (init_done) updates_seen++;
          rd_shadow[pc][i] = v;
        end else begin
          if (init_done && iabs(v - wr_main[pc][i]) > 1) fail("write shadow tap more than one from the main tap");
          if (init_done) updates_seen++;
          wr_shadow[pc][i] = v;
        end
      end
      PHYCTL_RD_PROBE, PHYCTL_WR_PROBE: begin
        if (init_done && (round_starts[pc].size() == 0 || cycle - last_probe_write[pc] > ROUND_GAP)) begin
          round_starts[pc].push_back(cycle);
        end
        last_probe_write[pc] = cycle;
        if (i >= BITS) begin
          fail("tap update out of range");
        end else if (phy_sel == PHYCTL_RD_PROBE) begin
          rd_prb[pc][v>>6][i] = v & 63;
        end else begin
          wr_prb[pc][v>>6][i] = v & 63;
        end
      end
      PHYCTL_COMMIT: begin
        if (init_done) commits++;
        for (int d = 0; d < BITS; d++) begin
          rd_main[pc][d] = rd_shadow[pc][d];
          wr_main[pc][d] = wr_shadow[pc][d];
        end
      end
      PHYCTL_VREF: vref[pc] = v;
      default:     fail("unknown PHY control select");
    endcase
  endfunction

  // ===========================================================================
  // Drift and tracking check
  // ===========================================================================
  always @(posedge clk) begin
    int lag;
    int wlag;
    if (rst_n && drift_on && cycle % DRIFT_CYCLES == 0) begin
      for (int pc = 0; pc < NUM_PC; pc++) begin
        for (int d = 0; d < BITS; d++) begin
          if (rd_centre[pc][d] + rd_dir[pc][d] < 14 || rd_centre[pc][d] + rd_dir[pc][d] > 50)
            rd_dir[pc][d] *= -1;
          if (wr_centre[pc][d] + wr_dir[pc][d] < 14 || wr_centre[pc][d] + wr_dir[pc][d] > 50)
            wr_dir[pc][d] *= -1;
          rd_centre[pc][d] += rd_dir[pc][d];
          wr_centre[pc][d] += wr_dir[pc][d];
        end
      end
    end
    if (rst_n && check_track) begin
      for (int pc = 0; pc < NUM_PC; pc++) begin
        for (int d = 0; d < BITS; d++) begin
          lag  = iabs(rd_main[pc][d] - rd_centre[pc][d]);
          wlag = iabs(wr_main[pc][d] - wr_centre[pc][d]);
          if (wlag > lag) lag = wlag;
          if (lag > worst_lag) worst_lag = lag;
          if (lag > track_limit)
            fail($sformatf("pc%0d bit %0d is %0d taps off centre", pc, d, lag));
        end
      end
    end
  end

  // ===========================================================================
  // Drift access groups
  // ===========================================================================
  // Group of a drift access: 0 probe writes, 1 probe reads, 2 read-backs.
  // With every request granted at once, each group of four must be granted
  // in four consecutive cycles, and a round must make twelve grants in the
  // group order W B R or W R B.
  bit     check_groups = 0;
  int     group_runs = 0;
  int     group_splits = 0;
  int     rounds_seen = 0;
  int     round_faults = 0;
  int     run_group     [NUM_PC];
  int     run_length    [NUM_PC];
  longint run_last      [NUM_PC];
  longint round_first   [NUM_PC];
  int     round_grants  [NUM_PC];
  string  round_order   [NUM_PC];

  task automatic close_run(int pc);
    if (run_group[pc] >= 0) begin
      group_runs++;
      if (run_length[pc] != SETS) begin
        group_splits++;
        fail($sformatf("pc%0d: group %0d granted as a run of %0d", pc, run_group[pc],
                       run_length[pc]));
      end
    end
    run_group[pc]  = -1;
    run_length[pc] = 0;
  endtask

  task automatic close_round(int pc);
    if (round_grants[pc] != 0) begin
      rounds_seen++;
      if (round_grants[pc] != 3 * SETS || !(round_order[pc] inside {"WBR", "WRB"})) begin
        round_faults++;
        fail($sformatf("pc%0d: round from cycle %0d made %0d grants in the group order %s", pc,
                       round_first[pc], round_grants[pc], round_order[pc]));
      end
    end
    round_grants[pc] = 0;
    round_order[pc]  = "";
  endtask

  always @(posedge clk) begin
    int group;
    if (rst_n && check_groups) begin
      for (int pc = 0; pc < NUM_PC; pc++) begin
        if (req_grant[pc] && init_done && !train_busy) begin
          group = req[pc].write ? 0 : ((req[pc].probe != cou_maint_pkg::PROBE_MAIN) ? 1 : 2);
          if (cycle - run_last[pc] > ROUND_GAP) begin
            close_round(pc);
            round_first[pc] = cycle;
          end
          round_grants[pc]++;
          if (group == run_group[pc] && cycle == run_last[pc] + 1) begin
            run_length[pc]++;
          end else begin
            close_run(pc);
            run_group[pc]  = group;
            run_length[pc] = 1;
            round_order[pc] = {round_order[pc], (group == 0) ? "W" : ((group == 1) ? "R" : "B")};
          end
          run_last[pc] = cycle;
        end
      end
    end
  end

  // ===========================================================================
  // Test helpers
  // ===========================================================================
  task automatic randomize_eyes();
    for (int pc = 0; pc < NUM_PC; pc++) begin
      for (int l = 0; l < LANES; l++) skew[pc][l] = $urandom_range(7);
      for (int d = 0; d < BITS; d++) begin
        rd_centre[pc][d] = 18 + $urandom_range(28);
        wr_centre[pc][d] = 18 + $urandom_range(28);
        vref_opt[pc][d]  = 22 + $urandom_range(20);
        rd_dir[pc][d]    = $urandom_range(1) ? 1 : -1;
        wr_dir[pc][d]    = $urandom_range(1) ? 1 : -1;
        no_eye[pc][d]    = 0;
      end
    end
  endtask

  task automatic phy_reset();
    for (int pc = 0; pc < NUM_PC; pc++) begin
      for (int l = 0; l < LANES; l++) gate[pc][l] = 0;
      for (int d = 0; d < BITS; d++) begin
        rd_main[pc][d]   = 32;
        rd_shadow[pc][d] = 32;
        wr_main[pc][d]   = 32;
        wr_shadow[pc][d] = 32;
        for (int s = 0; s < SETS; s++) begin
          rd_prb[pc][s][d] = 32;
          wr_prb[pc][s][d] = 32;
        end
      end
      vref[pc]  = 32;
      pmode[pc] = 0;
      seed[pc]  = '0;
      for (int c = 0; c < 64; c++) mem[pc][c] = '0;
      maint_bursts[pc] = 0;
    end
  endtask

  task automatic core_reset(int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic start_training();
    @(posedge clk);
    train_start <= 1'b1;
    @(posedge clk);
    train_start <= 1'b0;
  endtask

  task automatic wait_training(output longint took);
    longint t0 = cycle;
    do @(posedge clk); while (!train_busy && cycle - t0 < 10);
    while (train_busy && cycle - t0 < 4 * TRAIN_BOUND) @(posedge clk);
    took = cycle - t0;
    if (train_busy) fail("training did not finish");
  endtask

  task automatic read_result(int k, output bit [31:0] data);
    @(posedge clk);
    res_req  <= 1'b1;
    res_addr <= 8'(k);
    @(posedge clk);
    res_req <= 1'b0;
    @(posedge clk);
    data = res_data;
  endtask

  // Reference Vref choice: widest worst-bit eye over the swept codes
  function automatic int width_at(int pc, int d, int v);
    int n = 0;
    for (int t = 0; t < TAPS; t++) if (iabs(t - rd_centre[pc][d]) <= read_half(pc, d, v)) n++;
    return n;
  endfunction

  task automatic check_trained();
    bit [31:0] data;
    for (int pc = 0; pc < NUM_PC; pc++) begin
      int best_v = -1;
      int best_w = 0;
      for (int i = 0; i < 8; i++) begin
        int v = 16 + 4 * i;
        int w = 1000;
        for (int d = 0; d < BITS; d++) if (width_at(pc, d, v) < w) w = width_at(pc, d, v);
        if (w > best_w) begin
          best_w = w;
          best_v = v;
        end
      end
      if (vref[pc] != best_v) fail($sformatf("pc%0d Vref %0d, expected %0d", pc, vref[pc], best_v));
      for (int l = 0; l < LANES; l++) begin
        if (gate[pc][l] != skew[pc][l])
          fail($sformatf("pc%0d lane %0d gate %0d, skew %0d", pc, l, gate[pc][l], skew[pc][l]));
      end
      for (int d = 0; d < BITS; d++) begin
        if (iabs(rd_main[pc][d] - rd_centre[pc][d]) > 1) begin
          fail($sformatf(
               "pc%0d bit %0d read tap %0d, centre %0d", pc, d, rd_main[pc][d], rd_centre[pc][d]));
        end
        if (iabs(wr_main[pc][d] - wr_centre[pc][d]) > 1) begin
          fail($sformatf(
               "pc%0d bit %0d write tap %0d, centre %0d", pc, d, wr_main[pc][d], wr_centre[pc][d]));
        end
      end
      read_result(128 * pc + 0, data);
      for (int l = 0; l < LANES; l++) begin
        if (int'(data[3*l+:3]) != skew[pc][l])
          fail($sformatf("pc%0d result gate of lane %0d", pc, l));
      end
      read_result(128 * pc + 1, data);
      if (int'(data[5:0]) != best_v || int'(data[14:8]) != best_w || int'(data[22:16]) != 2 * WRITE_HALF + 1) begin
        fail($sformatf(
             "pc%0d result summary %h, expected Vref %0d width %0d", pc, data, best_v, best_w));
      end
      for (int d = 0; d < BITS; d++) begin
        read_result(128 * pc + 8 + d, data);
        if (int'(data[5:0]) != rd_main[pc][d] || int'(data[13:8]) != wr_main[pc][d]
            || int'(data[22:16]) != width_at(
                pc, d, best_v
            ) || int'(data[30:24]) != 2 * WRITE_HALF + 1) begin
          fail($sformatf("pc%0d result of bit %0d is %h", pc, d, data));
        end
      end
    end
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================
  task automatic test_train();
    longint took;
    randomize_eyes();
    start_training();
    wait_training(took);
    $display("training took %0d cycles", took);
    if (took > TRAIN_BOUND)
      fail($sformatf("training took %0d cycles, bound %0d", took, TRAIN_BOUND));
    if (!init_done || train_error) fail("training did not succeed");
    if (train_info != 32'h0004_0000) fail($sformatf("TRAIN_INFO %h after success", train_info));
    check_trained();
  endtask

  // A row sequence chosen before the start runs to its end, and training
  // waits for it and no longer
  task automatic test_train_rows();
    longint took;
    longint row_end;
    randomize_eyes();
    load_pct = 50;
    repeat (300) @(posedge clk);
    row_until[1] = cycle + 600;
    row_end      = row_until[1];
    start_training();
    load_pct = 0;
    wait_training(took);
    $display("training took %0d cycles, first request %0d cycles after the row", took,
             train_grant_at - row_end);
    if (train_grant_at <= row_end) fail("no training request after the row sequence ended");
    if (train_grant_at > row_end + 200) fail("training did not start soon after the row ended");
    if (took > TRAIN_BOUND)
      fail($sformatf("training took %0d cycles, bound %0d", took, TRAIN_BOUND));
    if (!init_done || train_error) fail("training did not succeed");
    check_trained();
  endtask

  task automatic test_train_fail();
    longint took;
    randomize_eyes();
    no_eye[1][37] = 1;
    start_training();
    wait_training(took);
    if (init_done || !train_error) fail("training with a dead bit did not report an error");
    if (train_info != (32'h0005_0000 | (37 << 4) | (1 << 3) | 2))
      fail($sformatf("TRAIN_INFO %h", train_info));
    if (pmode[1]) fail("read-pattern mode left on after a failure");

    // A new start clears the error and trains again
    no_eye[1][37] = 0;
    start_training();
    wait_training(took);
    if (!init_done || train_error) fail("training after a failure did not succeed");
    if (train_info != 32'h0004_0000)
      fail($sformatf("TRAIN_INFO %h after the retraining", train_info));
    check_trained();
  endtask

  task automatic test_drift(int load);
    longint took;
    longint t0;
    longint cycles;
    randomize_eyes();
    load_pct = load;
    start_training();
    wait_training(took);
    if (!init_done) fail("training failed");
    for (int pc = 0; pc < NUM_PC; pc++) maint_bursts[pc] = 0;
    probes_dut    = 0;
    updates_dut   = 0;
    updates_seen  = 0;
    data_errors   = 0;
    client_bursts = 0;
    check_track   = 1;
    drift_on      = 1;
    t0            = cycle;
    cycles        = 24 * DRIFT_CYCLES;
    repeat (cycles) @(posedge clk);
    drift_on    = 0;
    check_track = 0;
    $display(
        "drift: %0d cycles, worst offset %0d taps, %0d updates, bursts %0d/%0d, data errors %0d",
        cycles, worst_lag, updates_seen, maint_bursts[0], maint_bursts[1], data_errors);
    for (int pc = 0; pc < NUM_PC; pc++) begin
      real pct = 100.0 * real'(maint_bursts[pc]) / real'(cycles);
      $display("pc%0d maintenance data cycles %0.3f%%", pc, pct);
      if (pct > 1.0) fail("maintenance bandwidth above 1%");
    end
    if (data_errors != 0) fail("client bursts sampled outside the eye");
    if (updates_dut != updates_seen)
      fail($sformatf("DRIFT_UPDATES counted %0d, seen %0d", updates_dut, updates_seen));
    if (probes_dut != maint_bursts[0] + maint_bursts[1]) fail("DRIFT_PROBES count differs");
    if (updates_seen < 40) fail("too few drift updates for the drift applied");
    $display("client bursts %0d, commits %0d, maintenance reads returned out of order %0d, admission held %0d cycles",
             client_bursts, commits, reordered, held_cycles);
    if (held_cycles != 0) fail("client admission held by the drift tracker");
    if (commits == 0) fail("no commit of moved main taps");
    if (reordered == 0) fail("no maintenance read returned out of order");
    if (client_bursts == 0) fail("no client traffic");
  endtask

  // Every request granted when shown: each group of a round is granted in
  // consecutive cycles, probe writes included
  task automatic test_drift_group();
    longint took;
    randomize_eyes();
    load_pct = 30;
    start_training();
    wait_training(took);
    if (!init_done) fail("training failed");
    for (int pc = 0; pc < NUM_PC; pc++) begin
      run_group[pc]   = -1;
      run_length[pc]  = 0;
      run_last[pc]    = cycle;
      round_first[pc] = cycle;
      round_grants[pc] = 0;
      round_order[pc] = "";
    end
    grant_all    = 1;
    check_groups = 1;
    repeat (12 * 2800) @(posedge clk);
    check_groups = 0;
    // A round cut off by the end of the check is left out
    for (int pc = 0; pc < NUM_PC; pc++) begin
      close_run(pc);
      if (round_grants[pc] == 3 * SETS) close_round(pc);
    end
    $display("drift_group: %0d groups, %0d split, %0d rounds, %0d not in a group order of the specification",
             group_runs, group_splits, rounds_seen, round_faults);
    if (group_runs < 6 * 2 * 3) fail("too few drift groups");
  endtask

  // DRIFT_PERIOD written from 0 after training: PC0 is due in the first
  // enabled cycle and PC1 half a period later, then each a period apart
  task automatic test_drift_start();
    localparam int PERIOD = 2000;
    localparam int ROUNDS = 4;
    localparam int START_SLACK = 100;
    longint took;
    longint enabled_at;
    randomize_eyes();
    load_pct = 0;
    drift_period <= '0;
    start_training();
    wait_training(took);
    if (!init_done) fail("training failed");
    repeat (500) @(posedge clk);
    for (int pc = 0; pc < NUM_PC; pc++) round_starts[pc].delete();
    drift_period <= 24'(PERIOD);
    @(posedge clk);
    enabled_at = cycle;
    repeat (ROUNDS * PERIOD + PERIOD / 2) @(posedge clk);
    for (int pc = 0; pc < NUM_PC; pc++) begin
      string starts = "";
      foreach (round_starts[pc][k]) starts = {starts, $sformatf(" %0d", round_starts[pc][k] - enabled_at)};
      $display("pc%0d rounds start at cycles%s after the enable", pc, starts);
      if (round_starts[pc].size() < ROUNDS) begin
        fail($sformatf("pc%0d ran %0d rounds in %0d periods", pc, round_starts[pc].size(), ROUNDS));
        continue;
      end
      for (int k = 0; k < ROUNDS; k++) begin
        longint due_at;
        longint offset;
        due_at = longint'(k * PERIOD + pc * (PERIOD / 2));
        offset = round_starts[pc][k] - enabled_at - due_at;
        if (offset < 0 || offset > START_SLACK) begin
          fail($sformatf("pc%0d round %0d starts %0d cycles after the enable, due at %0d", pc, k,
                         round_starts[pc][k] - enabled_at, due_at));
        end
      end
    end
  endtask

  task automatic test_reset();
    longint took;
    randomize_eyes();
    start_training();
    repeat (20000 + $urandom_range(60000)) @(posedge clk);
    if (!train_busy) fail("training not running at the reset");
    core_reset(3);
    if (train_busy || init_done || train_error || train_info != 0)
      fail("status not cleared by a core reset");
    for (int pc = 0; pc < NUM_PC; pc++) begin
      pmode[pc] = 0;
      for (int c = 0; c < 64; c++) mem[pc][c] = '0;
    end
    repeat (50) @(posedge clk);
    start_training();
    wait_training(took);
    if (!init_done) fail("training after a reset failed");
    check_trained();
  endtask

  task automatic test_phyctl();
    longint took;
    randomize_eyes();
    drift_period <= '0;
    @(posedge clk);
    sw_valid <= 1'b1;
    sw_pc    <= 1'b1;
    sw_sel   <= PHYCTL_GATE;
    sw_index <= 7'd3;
    sw_value <= 8'd5;
    @(posedge clk);
    sw_valid <= 1'b0;
    @(posedge clk);
    @(posedge clk);
    if (gate[1][3] != 5) fail("PHY_CTL write not applied while no engine owns the port");
    gate[1][3] = 0;
    start_training();
    repeat (1000) @(posedge clk);
    sw_valid <= 1'b1;
    sw_sel   <= PHYCTL_RD_MAIN;
    sw_index <= 7'd9;
    sw_value <= 8'd60;
    @(posedge clk);
    sw_valid <= 1'b0;
    wait_training(took);
    if (!train_info[17]) fail("dropped PHY_CTL write not flagged");
    check_trained();
  endtask

  task automatic test_budget();
    longint took;
    longint cycles;
    randomize_eyes();
    drift_budget <= 16'd3;
    start_training();
    wait_training(took);
    for (int pc = 0; pc < NUM_PC; pc++) maint_bursts[pc] = 0;
    cycles = 10 * 2800;
    repeat (cycles) @(posedge clk);
    // A budget of 3 is below the charge of a round, so rounds start only in
    // refresh shadows, which are exempt: at most one round per shadow, plus
    // one that was running at the start of the count
    for (int pc = 0; pc < NUM_PC; pc++) begin
      $display("pc%0d: %0d bursts in %0d periods at budget 3", pc, maint_bursts[pc], 10);
      if (maint_bursts[pc] > 12 * (cycles / REFRESH_EVERY + 2)) fail("budget exceeded");
      if (maint_bursts[pc] == 0) fail("no probes at all");
    end
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    string name;
    cycle        = 0;
    rst_n        = 1'b0;
    train_start  = 1'b0;
    drift_period = 24'd2800;
    drift_budget = 16'd32;
    sw_valid     = 1'b0;
    sw_pc        = 1'b0;
    sw_sel       = PHYCTL_GATE;
    sw_index     = '0;
    sw_value     = '0;
    res_req      = 1'b0;
    res_addr     = '0;
    shadow       = '0;
    maint_data   = '0;
    maint_slot   = '0;
    wb_free_slot = '0;
    phy_reset();
    randomize_eyes();
    if (!$value$plusargs("TEST=%s", name)) name = "train";
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    case (name)
      "train":      test_train();
      "train_fail": test_train_fail();
      "train_rows": test_train_rows();
      "drift":      test_drift(30);
      "drift_busy": test_drift(95);
      "drift_readback_gap": begin
        readback_gap = READBACK_GAP;
        test_drift(30);
      end
      "drift_start": test_drift_start();
      "drift_group": test_drift_group();
      "reset":      test_reset();
      "phyctl":     test_phyctl();
      "budget":     test_budget();
      default:      fail({"unknown test ", name});
    endcase
    repeat (100) @(posedge clk);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  // Cycle watchdog
  initial begin
    #(longint'(2 * CLK_HALF) * 2000000);
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
