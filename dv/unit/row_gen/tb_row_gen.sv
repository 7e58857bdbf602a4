// =============================================================================
// tb_row_gen.sv : unit testbench of the row command generator
// =============================================================================

module tb_row_gen;
  import cou_pkg::*;
  import tb_timing_model_pkg::*;

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam int HALF_PERIOD = 500;
  localparam int MAX_ERRORS = 10;
  localparam int SEQ_COLS = 64;
  localparam int ROW_PER_VBA = 2;
  localparam int PASS_LIMIT = 7;
  localparam int MAINT_SRC = 4;
  localparam longint NO_CYCLE = -1000;

  // Cycles from the spacing running out to the ACT A grant: choice, offer
  // and one phase of rounding
  localparam int SPACE_SLACK_TCK = 6;

  // Cycles after the last column from which the bus counts as idle
  localparam int IDLE_CYCLES = 16;

  // ===========================================================================
  // Types
  // ===========================================================================
  typedef struct {
    bit     write;
    int     vba;
    int     row;
    int     base;
    int     src;
    bit     probe;
    longint adm_cyc;
    int     stage;
    longint t_a;
    longint t_b;
    longint act_a_cyc;
    int     ncols;
    longint first_cyc;
    longint last_cyc;
    longint first_ts;
  } rq_t;

  localparam int STAGE_QUEUED = 0;
  localparam int STAGE_ACT_A = 1;
  localparam int STAGE_ACT_B = 2;
  localparam int STAGE_STREAM = 3;
  localparam int STAGE_DONE = 4;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  logic                                        clk;
  logic                                        rst_n;
  longint                                      cyc;

  timing_t                                     timing;
  logic        [  NUM_REQS-1:0][ WEIGHT_W-1:0] weight;
  logic                                        adm_valid;
  adm_t                                        adm;
  logic                                        retire_valid;
  logic                                        retire_write;
  logic        [  NUM_VBAS-1:0]                row_pending;
  vba_state_e  [  NUM_VBAS-1:0]                vba_state;
  logic        [ NUM_BANKS-1:0]                bank_need;
  logic        [ NUM_BANKS-1:0]                bank_open;
  logic        [NUM_PHASES-1:0][NUM_BANKS-1:0] ready_act;
  logic        [NUM_PHASES-1:0][NUM_BANKS-1:0] ready_rd;
  logic        [NUM_PHASES-1:0][NUM_BANKS-1:0] ready_wr;
  issued_cmd_t [NUM_PHASES-1:0]                issued;
  logic        [  NUM_VBAS-1:0]                ref_block;
  logic        [  NUM_VBAS-1:0]                refreshing;
  row_cmd_t                                    act_cmd;
  logic                                        act_grant;
  col_cmd_t                                    col_cmd;
  logic                                        col_grant;
  logic                                        col_first;
  logic                                        seq_active;

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  always @(posedge clk) cyc <= cyc + 1;

  cou_row_gen #(
      .PC(0)
  ) u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_timing          (timing),
      .i_weight          (weight),
      .i_adm_valid       (adm_valid),
      .i_adm             (adm),
      .o_row_retire_valid(retire_valid),
      .o_row_retire_write(retire_write),
      .o_row_pending     (row_pending),
      .o_vba_state       (vba_state),
      .o_bank_need       (bank_need),
      .i_bank_open       (bank_open),
      .i_ready_act       (ready_act),
      .i_ready_rd        (ready_rd),
      .i_ready_wr        (ready_wr),
      .i_issued          (issued),
      .i_ref_block       (ref_block),
      .i_vba_refreshing  (refreshing),
      .o_act_cmd         (act_cmd),
      .i_act_grant       (act_grant),
      .o_col_cmd         (col_cmd),
      .i_col_grant       (col_grant),
      .o_col_first       (col_first),
      .o_seq_active      (seq_active)
  );

  // ===========================================================================
  // Tracker and arbiter model
  // ===========================================================================
  // The interval model stands in for cou_timing. Its ready vectors are one
  // cycle old, as the tracker's may be, and the arbiter checks against the
  // current state. The arbiter places the column in its earliest legal
  // phase and a row-class command in the other phase. It holds an ACT or a
  // first column at random to model other row-class commands and the column
  // path's window between sequences, and never holds a later column.
  timing_model                                 tm;
  logic        [NUM_PHASES-1:0][NUM_BANKS-1:0] ok_act;
  logic        [NUM_PHASES-1:0][NUM_BANKS-1:0] ok_pre;
  logic        [NUM_PHASES-1:0][NUM_BANKS-1:0] ok_rd;
  logic        [NUM_PHASES-1:0][NUM_BANKS-1:0] ok_wr;
  logic                                        hold_act;
  logic                                        hold_first;
  int                                          hold_act_pct;
  int                                          hold_first_pct;

  // Column path of the testbench: one ACT or PRE at a time
  row_cmd_t                                    cp_cmd;
  logic                                        cp_grant;
  bit                                          cp_open        [NUM_BANKS];

  logic                                        col_offer;
  logic        [NUM_PHASES-1:0]                col_ok;
  logic                                        col_go;
  logic                                        col_phase;
  logic                                        dut_row;
  logic                                        row_offer;
  cmd_e                                        row_kind;
  bank_t                                       row_bank;
  row_t                                        row_addr;
  logic        [NUM_PHASES-1:0]                row_ok;
  logic                                        row_go;
  logic                                        row_phase;

  always_comb begin
    col_offer = col_cmd.valid && !(col_first && hold_first);
    for (int p = 0; p < NUM_PHASES; p++) begin
      col_ok[p] = (col_cmd.kind inside {CMD_RD, CMD_RDA}) ? ok_rd[p][col_cmd.bank]
                                                          : ok_wr[p][col_cmd.bank];
    end
    col_go    = col_offer && (|col_ok);
    col_phase = !col_ok[0];

    dut_row   = act_cmd.valid && !hold_act
             && (ok_act[0][act_cmd.bank] || ok_act[1][act_cmd.bank]);
    row_offer = dut_row || cp_cmd.valid;
    row_kind  = dut_row ? CMD_ACT : cp_cmd.kind;
    row_bank  = dut_row ? act_cmd.bank : cp_cmd.bank;
    row_addr  = dut_row ? act_cmd.row : cp_cmd.row;
    for (int p = 0; p < NUM_PHASES; p++) begin
      row_ok[p] = (row_kind == CMD_ACT) ? ok_act[p][row_bank] : ok_pre[p][row_bank];
    end
    row_phase = col_go ? !col_phase : !row_ok[0];
    row_go    = row_offer && row_ok[row_phase] && !(col_go && (row_bank == col_cmd.bank));

    act_grant = row_go && dut_row;
    cp_grant  = row_go && !dut_row;
    col_grant = col_go;

    issued    = '0;
    for (int p = 0; p < NUM_PHASES; p++) begin
      issued[p].kind = CMD_NOP;
      if (col_go && (col_phase == 1'(p))) begin
        issued[p].valid = 1'b1;
        issued[p].kind  = col_cmd.kind;
        issued[p].bank  = col_cmd.bank;
        issued[p].row   = col_cmd.row;
        issued[p].col   = col_cmd.col;
        issued[p].probe = col_cmd.probe;
      end else if (row_go && (row_phase == 1'(p))) begin
        issued[p].valid = 1'b1;
        issued[p].kind  = row_kind;
        issued[p].bank  = row_bank;
        issued[p].row   = row_addr;
      end
    end
  end

  // Tables for the next cycle: ready vectors from the state before this
  // cycle's commands, exact checks from the state after them
  logic [NUM_PHASES-1:0][NUM_BANKS-1:0] next_ready_act;
  logic [NUM_PHASES-1:0][NUM_BANKS-1:0] next_ready_rd;
  logic [NUM_PHASES-1:0][NUM_BANKS-1:0] next_ready_wr;
  logic [NUM_PHASES-1:0][NUM_BANKS-1:0] next_ok_act;
  logic [NUM_PHASES-1:0][NUM_BANKS-1:0] next_ok_pre;
  logic [NUM_PHASES-1:0][NUM_BANKS-1:0] next_ok_rd;
  logic [NUM_PHASES-1:0][NUM_BANKS-1:0] next_ok_wr;
  logic [ NUM_BANKS-1:0]                next_open;

  task automatic tables_ready(longint for_cyc);
    for (int p = 0; p < NUM_PHASES; p++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        next_ready_act[p][b] = tm.legal(CMD_ACT, b, int'(2 * for_cyc + p));
        next_ready_rd[p][b]  = tm.legal(CMD_RD, b, int'(2 * for_cyc + p));
        next_ready_wr[p][b]  = tm.legal(CMD_WR, b, int'(2 * for_cyc + p));
      end
    end
  endtask

  task automatic tables_exact(longint for_cyc);
    for (int p = 0; p < NUM_PHASES; p++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        next_ok_act[p][b] = tm.legal(CMD_ACT, b, int'(2 * for_cyc + p));
        next_ok_pre[p][b] = tm.legal(CMD_PRE, b, int'(2 * for_cyc + p));
        next_ok_rd[p][b]  = tm.legal(CMD_RD, b, int'(2 * for_cyc + p));
        next_ok_wr[p][b]  = tm.legal(CMD_WR, b, int'(2 * for_cyc + p));
      end
    end
    for (int b = 0; b < NUM_BANKS; b++) next_open[b] = tm.open[b];
  endtask

  always @(posedge clk) begin
    ready_act  <= next_ready_act;
    ready_rd   <= next_ready_rd;
    ready_wr   <= next_ready_wr;
    ok_act     <= next_ok_act;
    ok_pre     <= next_ok_pre;
    ok_rd      <= next_ok_rd;
    ok_wr      <= next_ok_wr;
    bank_open  <= next_open;
    hold_act   <= ($urandom_range(99) < hold_act_pct);
    hold_first <= ($urandom_range(99) < hold_first_pct);
  end

  // ===========================================================================
  // Reference model of the row path
  // ===========================================================================
  rq_t    recs                 [       $];
  int     cur;
  int     errors;
  longint col_total;
  longint last_col_cyc;
  bit     exp_retire;
  bit     exp_retire_write;
  longint prev_act_a           [NUM_VBAS];
  bit     prev_write           [NUM_VBAS];
  bit     prev_seen            [NUM_VBAS];
  bit     block_prev           [NUM_VBAS];
  bit     check_stall;
  bit     monitor_on;
  int     gap_count;
  int     gap_cycles;
  int     gap_seen;
  int     start_order          [       $];
  longint space_over_max;
  int     adm_seen;

  // Previous-cycle copies used by the checks
  bit     exp_retire_now;
  bit     exp_retire_write_now;
  bit     block_refreshing     [NUM_VBAS];

  task automatic fail(string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cyc, msg);
    if (errors >= MAX_ERRORS) begin
      $fatal(1, "too many errors");
    end
  endtask

  function automatic int bank_a_of(int vba);
    return {vba[2], 1'b0, vba[1:0]};
  endfunction

  function automatic int bank_b_of(int vba);
    return bank_a_of(vba) + 4;
  endfunction

  function automatic int rcd_of(bit write);
    return write ? int'(timing.t_rcdwr) : int'(timing.t_rcdrd);
  endfunction

  function automatic int live_count(bit write);
    int n;
    n = 0;
    foreach (recs[k]) if (recs[k].write == write && recs[k].stage != STAGE_DONE) n++;
    return n;
  endfunction

  function automatic int vba_count(int vba);
    int n;
    n = 0;
    foreach (recs[k]) if (recs[k].vba == vba && recs[k].stage != STAGE_DONE) n++;
    return n;
  endfunction

  function automatic bit vba_started(int vba);
    foreach (recs[k]) begin
      if (recs[k].vba == vba && recs[k].stage inside {STAGE_ACT_A, STAGE_ACT_B, STAGE_STREAM}) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Oldest unfinished request of a VBA
  function automatic int oldest_of(int vba);
    foreach (recs[k]) if (recs[k].vba == vba && recs[k].stage != STAGE_DONE) return k;
    return -1;
  endfunction

  // ACT: ACT A belongs to the oldest unfinished request of its VBA, ACT B
  // to the request whose ACT A went last on that VBA
  task automatic on_act(int bank, int row, longint ts);
    int vba;
    int id;
    vba = bank_vba(bank_t'(bank));
    id  = oldest_of(vba);
    if (id < 0) begin
      fail($sformatf("ACT to bank %0d with no row request on VBA %0d", bank, vba));
      return;
    end
    if (bank == bank_a_of(vba)) begin
      if (recs[id].stage != STAGE_QUEUED) begin
        fail($sformatf("second ACT A for request %0d", id));
        return;
      end
      if (recs[id].row != row) begin
        fail($sformatf(
             "ACT A row %0h, oldest request %0d on VBA %0d has row %0h", row, id, vba, recs[id].row
             ));
      end
      if (block_prev[vba]) begin
        fail($sformatf("ACT A to VBA %0d blocked by refresh in the previous cycle", vba));
      end
      if (prev_seen[vba]) begin
        longint need;
        need = prev_act_a[vba] + (prev_write[vba] ? int'(timing.t_w2ws) : int'(timing.t_r2rs));
        if (ts < need) begin
          fail($sformatf("ACT A on VBA %0d at %0d tCK, spacing needs %0d", vba, ts, need));
        end
        if ((2 * recs[id].adm_cyc + 8 < need) && (ts - need > space_over_max)) begin
          space_over_max = ts - need;
        end
      end
      recs[id].stage     = STAGE_ACT_A;
      recs[id].t_a       = ts;
      recs[id].act_a_cyc = cyc;
      prev_act_a[vba]    = ts;
      prev_write[vba]    = recs[id].write;
      prev_seen[vba]     = 1'b1;
      start_order.push_back(id);
    end else begin
      if (recs[id].stage != STAGE_ACT_A) begin
        fail($sformatf(
             "ACT B to VBA %0d before its ACT A (request %0d stage %0d)", vba, id, recs[id].stage));
        return;
      end
      if (recs[id].row != row) fail($sformatf("ACT B row %0h for request %0d", row, id));
      if (ts - recs[id].t_a < int'(timing.t_rrds)) begin
        fail($sformatf("ACT B %0d tCK after ACT A, tRRDS %0d", ts - recs[id].t_a, timing.t_rrds));
      end
      recs[id].stage = STAGE_ACT_B;
      recs[id].t_b   = ts;
    end
  endtask

  // Column i of a request, built from its admission
  task automatic check_column(int id, longint ts);
    int   i;
    int   bank;
    bit   last;
    cmd_e kind;
    i    = recs[id].ncols;
    bank = i[0] ? bank_b_of(recs[id].vba) : bank_a_of(recs[id].vba);
    last = (i >= SEQ_COLS - 2);
    kind = recs[id].write ? (last ? CMD_WRA : CMD_WR) : (last ? CMD_RDA : CMD_RD);
    if (int'(col_cmd.bank) != bank || int'(col_cmd.col) != i / 2 || col_cmd.kind != kind
        || int'(col_cmd.row) != recs[id].row || col_cmd.probe != recs[id].probe) begin
      fail($sformatf(
           "request %0d column %0d: %s bank %0d col %0d, expected %s bank %0d col %0d",
           id,
           i,
           col_cmd.kind.name(),
           col_cmd.bank,
           col_cmd.col,
           kind.name(),
           bank,
           i / 2
           ));
    end
    if (recs[id].write) begin
      int slot;
      slot = (recs[id].base / 64) * 64 + (recs[id].base + i) % 64;
      if (int'(col_cmd.wtag.slot) != slot || int'(col_cmd.wtag.src) != recs[id].src
          || col_cmd.wtag.word_en != '1 || col_cmd.wtag.merge) begin
        fail($sformatf(
             "request %0d column %0d: write tag slot %0d src %0d, expected %0d %0d",
             id,
             i,
             col_cmd.wtag.slot,
             col_cmd.wtag.src,
             slot,
             recs[id].src
             ));
      end
    end else begin
      rtag_kind_e tag_kind;
      tag_kind = (recs[id].src == MAINT_SRC) ? RTAG_MAINT : RTAG_CLIENT;
      if (int'(col_cmd.rtag.slot) != (recs[id].base + i) % RB_SLOTS
          || int'(col_cmd.rtag.src) != recs[id].src || col_cmd.rtag.kind != tag_kind
          || col_cmd.rtag.bank != col_cmd.bank || col_cmd.rtag.row != col_cmd.row
          || col_cmd.rtag.col != col_cmd.col) begin
        fail($sformatf(
             "request %0d column %0d: read tag slot %0d src %0d kind %0d",
             id,
             i,
             col_cmd.rtag.slot,
             col_cmd.rtag.src,
             col_cmd.rtag.kind
             ));
      end
    end
  endtask

  task automatic on_col(longint ts);
    int id;
    if (cur < 0) begin
      id = -1;
      foreach (recs[k]) begin
        if (id < 0 && recs[k].stage == STAGE_ACT_B && bank_a_of(
                recs[k].vba
            ) == int'(col_cmd.bank)) begin
          id = k;
        end
      end
      if (id < 0) begin
        fail($sformatf("column to bank %0d with no activated sequence", col_cmd.bank));
        return;
      end
      if (!col_first) fail("first column of a sequence without o_col_first");
      begin
        longint need;
        need = recs[id].t_a + rcd_of(recs[id].write);
        if (recs[id].t_b + rcd_of(recs[id].write) - int'(timing.t_ccds) > need) begin
          need = recs[id].t_b + rcd_of(recs[id].write) - int'(timing.t_ccds);
        end
        if (ts < need) begin
          fail($sformatf(
               "request %0d first column at %0d tCK, ACT A %0d, ACT B %0d need %0d",
               id,
               ts,
               recs[id].t_a,
               recs[id].t_b,
               need
               ));
        end
        // With nothing else on the bus and no holds, the first column goes in
        // the first slot at or after that time
        if (hold_first_pct == 0 && hold_act_pct == 0 && cyc > last_col_cyc + IDLE_CYCLES
            && ts > need + 1) begin
          fail($sformatf("request %0d first column at %0d tCK, %0d tCK late", id, ts, ts - need));
        end
      end
      if (last_col_cyc >= 0) begin
        gap_seen++;
        if (cyc != last_col_cyc + 1) begin
          gap_count++;
          gap_cycles += int'(cyc - last_col_cyc - 1);
        end
      end
      recs[id].stage     = STAGE_STREAM;
      recs[id].first_cyc = cyc;
      recs[id].first_ts  = ts;
      cur                = id;
    end else begin
      id = cur;
      if (col_first) fail($sformatf("o_col_first while request %0d streams", id));
    end
    check_column(id, ts);
    recs[id].ncols++;
    col_total++;
    last_col_cyc = cyc;
    if (recs[id].ncols == SEQ_COLS) begin
      recs[id].stage    = STAGE_DONE;
      recs[id].last_cyc = cyc;
      cur               = -1;
      exp_retire        = 1'b1;
      exp_retire_write  = recs[id].write;
    end
  endtask

  // Per-cycle checks of the outputs against the model
  task automatic check_outputs();
    logic       [NUM_VBAS-1:0] pend;
    vba_state_e [NUM_VBAS-1:0] state;
    pend  = '0;
    state = {NUM_VBAS{VBA_IDLE}};
    foreach (recs[k]) begin
      bit live;
      live = (recs[k].adm_cyc < cyc) && !(recs[k].stage == STAGE_DONE && recs[k].last_cyc < cyc);
      if (live) pend[recs[k].vba] = 1'b1;
      if (recs[k].stage != STAGE_QUEUED && recs[k].act_a_cyc < cyc
          && !(recs[k].stage == STAGE_DONE && recs[k].last_cyc < cyc)) begin
        state[recs[k].vba] = recs[k].write ? VBA_WRITING : VBA_READING;
      end
    end
    for (int v = 0; v < NUM_VBAS; v++) begin
      if (block_refreshing[v]) state[v] = VBA_REFRESHING;
    end
    if (pend != row_pending) begin
      fail($sformatf("row pending %b, expected %b", row_pending, pend));
    end
    if (state != vba_state) begin
      fail($sformatf("VBA state %h, expected %h", vba_state, state));
    end
    if (retire_valid != exp_retire_now || (retire_valid && retire_write != exp_retire_write_now)) begin
      fail($sformatf(
           "retire %b write %b, expected %b %b",
           retire_valid,
           retire_write,
           exp_retire_now,
           exp_retire_write_now
           ));
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (bank_need[b] && !cp_open[b]) begin
        fail($sformatf("bank %0d asked closed but not held open by the column path", b));
      end
    end
    if (seq_active != (cur >= 0)) begin
      fail($sformatf("o_seq_active %b while %0s", seq_active, (cur >= 0) ? "streaming" : "idle"));
    end
  endtask

  always @(negedge clk) begin
    if (monitor_on && rst_n) begin
      monitor_cycle();
    end
  end

  task automatic monitor_cycle();
    bit stream_gap;
    if (adm_valid && adm.req.row) begin
      if (adm_seen >= recs.size()) begin
        fail("admission with no request in the model");
      end else begin
        recs[adm_seen].adm_cyc = cyc;
        adm_seen++;
      end
    end
    if ($test$plusargs("TRACE")) begin
      $display("cycle %0d adm %b/%b pending %b act %b bank %0d col %b bank %0d first %b", cyc,
               adm_valid, adm.req.row, row_pending, act_grant, act_cmd.bank, col_grant,
               col_cmd.bank, col_first);
    end
    check_outputs();
    exp_retire_now       = 1'b0;
    exp_retire_write_now = 1'b0;
    stream_gap           = (cur >= 0) && !col_grant;
    if (stream_gap && check_stall) begin
      fail($sformatf("request %0d stalled after %0d columns", cur, recs[cur].ncols));
    end

    tables_ready(cyc + 1);
    for (int p = 0; p < NUM_PHASES; p++) begin
      longint ts;
      ts = 2 * cyc + p;
      if (!issued[p].valid) continue;
      if (!tm.legal(issued[p].kind, int'(issued[p].bank), int'(ts))) begin
        fail($sformatf(
             "%s to bank %0d at %0d tCK breaks an interval",
             issued[p].kind.name(),
             issued[p].bank,
             ts
             ));
      end
      if (is_col_kind(issued[p].kind)) begin
        on_col(ts);
      end else if (act_grant) begin
        on_act(int'(issued[p].bank), int'(issued[p].row), ts);
      end else begin
        cp_open[issued[p].bank] = (issued[p].kind == CMD_ACT);
      end
      tm.commit(issued[p].kind, int'(issued[p].bank), issued[p].row, int'(ts));
    end
    tables_exact(cyc + 1);

    exp_retire_now       = exp_retire;
    exp_retire_write_now = exp_retire_write;
    exp_retire           = 1'b0;
    for (int v = 0; v < NUM_VBAS; v++) begin
      block_prev[v]       = ref_block[v] || refreshing[v];
      block_refreshing[v] = refreshing[v];
    end
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  int rd_slot_next[NUM_REQS];
  int wr_slot_next[NUM_REQS];

  function automatic int pick_src();
    return $urandom_range(NUM_REQS - 1);
  endfunction

  // Admission as the arbiter makes it: four entries per direction and at
  // most two requests per VBA
  task automatic admit(bit write, int vba, int src, output int id);
    rq_t r;
    while (live_count(write) >= ROW_ENTRIES || vba_count(vba) >= ROW_PER_VBA) @(posedge clk);
    r       = '{default: 0};
    r.write = write;
    r.vba   = vba;
    r.row   = $urandom_range((1 << ROW_W) - 1);
    r.src   = src;
    r.probe = ($urandom_range(9) == 0);
    if (write) begin
      r.base = src * WB_PORT_SLOTS + wr_slot_next[src];
      wr_slot_next[src] = (wr_slot_next[src] + 1 + $urandom_range(20)) % WB_PORT_SLOTS;
    end else begin
      r.base = rd_slot_next[src];
      rd_slot_next[src] = (rd_slot_next[src] + 1 + $urandom_range(60)) % RB_SLOTS;
    end
    r.stage     = STAGE_QUEUED;
    r.adm_cyc   = longint'(1) << 40;
    r.act_a_cyc = NO_CYCLE;
    r.last_cyc  = NO_CYCLE;
    // Driven just after the edge with blocking assignments, so that back-to-
    // back admissions from one process never race
    #1;
    adm_valid        = 1'b1;
    adm              = '0;
    adm.src          = req_id_t'(src);
    adm.req.write    = write;
    adm.req.row      = 1'b1;
    adm.req.bank     = bank_t'(bank_a_of(vba));
    adm.req.row_addr = row_t'(r.row);
    adm.req.slot     = wb_slot_t'(r.base);
    adm.req.burst    = burst_t'($urandom_range(31));
    adm.req.word_en  = '1;
    adm.req.probe    = r.probe;
    recs.push_back(r);
    id = recs.size() - 1;
    @(posedge clk);
    #1;
    adm_valid = 1'b0;
    // A column request on the admission port belongs to the column scheduler
    // and must be ignored here
    if ($urandom_range(3) == 0) begin
      adm_valid   = 1'b1;
      adm.req.row = 1'b0;
      @(posedge clk);
      #1;
      adm_valid = 1'b0;
    end
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  function automatic bit all_done();
    foreach (recs[k]) if (recs[k].stage != STAGE_DONE) return 1'b0;
    return 1'b1;
  endfunction

  task automatic drain(int limit);
    longint start;
    start = cyc;
    while (!all_done()) begin
      if (cyc - start > limit) begin
        foreach (recs[k]) begin
          if (recs[k].stage != STAGE_DONE) begin
            $display("request %0d VBA %0d stage %0d columns %0d", k, recs[k].vba, recs[k].stage,
                     recs[k].ncols);
          end
        end
        $fatal(1, "watchdog: row requests still open after %0d cycles", limit);
      end
      @(posedge clk);
    end
    wait_cycles(4);
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================
  // One request of each direction, alone
  task automatic t_single();
    int id;
    admit(1'b0, 2, 1, id);
    drain(500);
    admit(1'b1, 5, MAINT_SRC, id);
    drain(500);
    admit(1'b0, 7, MAINT_SRC, id);
    drain(500);
  endtask

  // Random admissions over every VBA and requester, with held ACTs and
  // first columns, and refresh blocking VBAs when asked
  task automatic t_rand_rows(int count, bit with_refresh);
    fork
      begin
        for (int k = 0; k < count; k++) begin
          int id;
          admit(($urandom_range(99) < 40), $urandom_range(NUM_VBAS - 1), pick_src(), id);
          if ($urandom_range(3) == 0) wait_cycles($urandom_range(40));
        end
      end
      begin
        if (with_refresh) refresh_driver(count * 40);
      end
    join
    drain(20000);
  endtask

  // Refresh engine stand-in: block a VBA, wait for it to go idle, mark it
  // refreshing for a while, then release it
  task automatic refresh_driver(int cycles);
    longint stop;
    stop = cyc + cycles;
    while (cyc < stop) begin
      int v;
      wait_cycles(20 + $urandom_range(200));
      v = $urandom_range(NUM_VBAS - 1);
      ref_block[v] <= 1'b1;
      @(posedge clk);
      wait_cycles(2);
      while (vba_started(v)) @(posedge clk);
      wait_cycles(2);
      refreshing[v] <= 1'b1;
      wait_cycles(10 + $urandom_range(40));
      refreshing[v] <= 1'b0;
      ref_block[v]  <= 1'b0;
    end
  endtask

  // Reads or writes rotating over VBAs with the queue kept full: the next
  // sequence must follow the running one with no gap
  task automatic t_pipeline(bit write, bit mixed, int count);
    longint start_cyc;
    longint start_cols;
    longint span;
    fork
      for (int k = 0; k < count; k++) begin
        int id;
        bit w;
        w = mixed ? bit'($urandom_range(1)) : write;
        admit(w, k % NUM_VBAS, k % NUM_PORTS, id);
      end
      begin
        wait (col_total > 2 * SEQ_COLS);
        start_cyc  = cyc;
        start_cols = col_total;
        wait (col_total > SEQ_COLS * (count - 2));
        span = cyc - start_cyc;
        $display("pipeline: %0d column grants in %0d cycles (%0.3f per cycle)",
                 col_total - start_cols, span, real'(col_total - start_cols) / real'(span));
      end
    join
    drain(5000);
    $display("pipeline: %0d of %0d sequence boundaries with a gap, %0d gap cycles", gap_count,
             gap_seen, gap_cycles);
    if (!mixed && gap_count != 0) fail("gap between sequences while timing allows none");
  endtask

  // Requests queued behind a running sequence are taken by weight, then age
  task automatic t_weighted();
    int ids[$];
    int id;
    int expect_order[$];
    weight[0] = 8'd8;
    weight[1] = 8'd1;
    weight[2] = 8'd2;
    weight[3] = 8'd2;
    weight[4] = 8'd1;
    for (int round = 0; round < 3; round++) begin
      start_order.delete();
      ids.delete();
      admit(1'b0, 0, 1, id);
      ids.push_back(id);
      admit(1'b1, 1, 3, id);
      ids.push_back(id);
      admit(1'b0, 2, 1, id);
      ids.push_back(id);
      admit(1'b0, 3, 2, id);
      ids.push_back(id);
      admit(1'b0, 4, 0, id);
      ids.push_back(id);
      drain(3000);
      // The first is running before the others arrive. Then weight 8, the
      // two of weight 2 in age order, and weight 1.
      expect_order.delete();
      expect_order.push_back(ids[0]);
      expect_order.push_back(ids[4]);
      expect_order.push_back(ids[1]);
      expect_order.push_back(ids[3]);
      expect_order.push_back(ids[2]);
      if (start_order.size() != expect_order.size()) begin
        fail($sformatf(
             "%0d sequences started, expected %0d", start_order.size(), expect_order.size()));
      end else begin
        foreach (expect_order[n]) begin
          if (start_order[n] != expect_order[n]) begin
            fail($sformatf(
                 "start %0d is request %0d, expected %0d", n, start_order[n], expect_order[n]));
          end
        end
      end
    end
  endtask

  // A light request is passed by at most PASS_LIMIT younger heavy ones
  task automatic t_pass_limit();
    int light;
    int younger;
    int id;
    weight[0] = 8'd8;
    weight[3] = 8'd1;
    fork
      begin
        for (int k = 0; k < 40; k++) begin
          admit(1'b0, k % 6, 0, id);
          if (k == 3) admit(1'b0, 7, 3, light);
        end
      end
    join
    drain(8000);
    younger = 0;
    foreach (start_order[n]) begin
      if (start_order[n] == light) break;
      if (start_order[n] > light) younger++;
    end
    $display("pass_limit: light request passed by %0d younger requests", younger);
    if (younger == 0) fail("weight had no effect on the choice");
    if (younger > PASS_LIMIT) fail($sformatf("light request passed %0d times", younger));
  endtask

  // Two requests on one VBA run in admission order, spaced by tR2RS or tW2WS
  task automatic t_same_vba();
    int id;
    space_over_max = 0;
    for (int k = 0; k < 12; k++) begin
      admit(bit'(k / 4 % 2), 5, k % NUM_REQS, id);
    end
    drain(20000);
    $display("same_vba: ACT A at most %0d tCK after its spacing ran out", space_over_max);
    if (int'(timing.t_r2rs) > 120 && space_over_max > SPACE_SLACK_TCK) begin
      fail("ACT A held well past its spacing");
    end
  endtask

  // Banks left open by the column path are asked closed, and ACT A waits
  // for their precharge
  task automatic t_bank_need();
    for (int round = 0; round < 6; round++) begin
      int vba;
      int bank;
      int id;
      longint asked;
      vba  = $urandom_range(NUM_VBAS - 1);
      bank = (round % 2 == 0) ? bank_a_of(vba) : bank_b_of(vba);
      cp_cmd <= '{valid: 1'b1, kind: CMD_ACT, bank: bank_t'(bank), row: row_t'(round)};
      while (!cp_open[bank]) @(posedge clk);
      cp_cmd <= '0;
      wait_cycles(5);
      if (bank_need != '0) fail("bank need without a row request");
      admit(round % 3 == 0, vba, round % NUM_REQS, id);
      asked = cyc;
      while (!bank_need[bank]) begin
        if (cyc - asked > 4) begin
          fail($sformatf("bank %0d not asked closed", bank));
          break;
        end
        @(posedge clk);
      end
      wait_cycles($urandom_range(30));
      if (recs[id].stage != STAGE_QUEUED) fail("ACT A with a bank of its VBA open");
      cp_cmd <= '{valid: 1'b1, kind: CMD_PRE, bank: bank_t'(bank), row: '0};
      while (cp_open[bank]) @(posedge clk);
      cp_cmd <= '0;
      drain(2000);
    end
  endtask

  // A VBA blocked by refresh starts nothing, and the others pass it
  task automatic t_ref_block();
    int blocked;
    int other;
    for (int round = 0; round < 4; round++) begin
      start_order.delete();
      ref_block[3] <= 1'b1;
      wait_cycles(2);
      admit(1'b0, 3, 0, blocked);
      admit(round[0], 4, 1, other);
      wait_cycles(300);
      if (recs[blocked].stage != STAGE_QUEUED) fail("sequence started on a blocked VBA");
      if (recs[other].stage != STAGE_DONE) fail("blocked VBA held back another VBA");
      refreshing[3] <= 1'b1;
      wait_cycles(30);
      refreshing[3] <= 1'b0;
      ref_block[3]  <= 1'b0;
      drain(2000);
    end
  endtask

  // Reset in mid-sequence: offers and vectors clear, and an admission in
  // the first cycle after reset runs
  task automatic t_reset_mid();
    for (int round = 0; round < 3; round++) begin
      int id;
      for (int k = 0; k < 6; k++) admit(k[0], k, k % NUM_REQS, id);
      wait_cycles(40 + $urandom_range(80));
      monitor_on = 1'b0;
      rst_n <= 1'b0;
      wait_cycles(1 + $urandom_range(3));
      #1;
      if (act_cmd.valid || col_cmd.valid || row_pending != '0 || retire_valid || seq_active) begin
        fail("offers or pending VBAs left in reset");
      end
      model_reset();
      rst_n <= 1'b1;
      monitor_on = 1'b1;
      admit(1'b0, 6, 1, id);
      drain(2000);
    end
  endtask

  // The DRAM model restarts too, since the unit test has no recovery PREA
  task automatic model_reset();
    recs.delete();
    tm.reset();
    cur          = -1;
    adm_seen     = 0;
    last_col_cyc = NO_CYCLE;
    exp_retire   = 1'b0;
    for (int v = 0; v < NUM_VBAS; v++) prev_seen[v] = 1'b0;
    for (int b = 0; b < NUM_BANKS; b++) cp_open[b] = 1'b0;
    tables_ready(cyc + 1);
    tables_exact(cyc + 1);
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    string test;
    int    value;
    if (!$value$plusargs("TEST=%s", test)) test = "single";

    timing = TIMING_DEFAULT;
    if ($value$plusargs("T_RRDS=%d", value)) timing.t_rrds = short_tck_t'(value);
    if ($value$plusargs("T_RRDL=%d", value)) timing.t_rrdl = short_tck_t'(value);
    if ($value$plusargs("T_RCDRD=%d", value)) timing.t_rcdrd = short_tck_t'(value);
    if ($value$plusargs("T_RCDWR=%d", value)) timing.t_rcdwr = short_tck_t'(value);
    if ($value$plusargs("T_CCDS=%d", value)) timing.t_ccds = short_tck_t'(value);
    if ($value$plusargs("T_CCDL=%d", value)) timing.t_ccdl = short_tck_t'(value);
    if ($value$plusargs("T_R2RS=%d", value)) timing.t_r2rs = short_tck_t'(value);
    if ($value$plusargs("T_W2WS=%d", value)) timing.t_w2ws = short_tck_t'(value);
    if ($value$plusargs("T_FAW=%d", value)) timing.t_faw = short_tck_t'(value);
    if ($value$plusargs("T_RTW=%d", value)) timing.t_rtw = short_tck_t'(value);
    hold_act_pct   = 0;
    hold_first_pct = 0;
    if ($value$plusargs("HOLD_ACT=%d", value)) hold_act_pct = value;
    if ($value$plusargs("HOLD_FIRST=%d", value)) hold_first_pct = value;

    tm = new(timing);
    for (int r = 0; r < NUM_REQS; r++) begin
      weight[r]       = 8'd1;
      rd_slot_next[r] = $urandom_range(RB_SLOTS - 1);
      wr_slot_next[r] = $urandom_range(WB_PORT_SLOTS - 1);
    end
    cyc            = 0;
    errors         = 0;
    col_total      = 0;
    gap_count      = 0;
    gap_cycles     = 0;
    gap_seen       = 0;
    check_stall    = (timing.t_ccdl <= 4) && (timing.t_ccds <= 2);
    space_over_max = 0;
    for (int v = 0; v < NUM_VBAS; v++) begin
      block_prev[v]       = 1'b0;
      block_refreshing[v] = 1'b0;
    end
    exp_retire_now       = 1'b0;
    exp_retire_write_now = 1'b0;

    rst_n                = 1'b0;
    adm_valid            = 1'b0;
    adm                  = '0;
    ref_block            = '0;
    refreshing           = '0;
    cp_cmd               = '0;
    model_reset();
    monitor_on = 1'b1;
    wait_cycles(5);
    rst_n <= 1'b1;
    wait_cycles(2);

    case (test)
      "single":       t_single();
      "rand_rows":    t_rand_rows(300, 1'b0);
      "rand_refresh": t_rand_rows(300, 1'b1);
      "pipeline_rd":  t_pipeline(1'b0, 1'b0, 48);
      "pipeline_wr":  t_pipeline(1'b1, 1'b0, 48);
      "pipeline_mix": t_pipeline(1'b0, 1'b1, 48);
      "weighted":     t_weighted();
      "pass_limit":   t_pass_limit();
      "same_vba":     t_same_vba();
      "bank_need":    t_bank_need();
      "ref_block":    t_ref_block();
      "reset_mid":    t_reset_mid();
      default:        $fatal(1, "unknown test %s", test);
    endcase

    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("%s: %0d requests, %0d column grants", test, recs.size(), col_total);
    $display("TEST PASSED");
    $finish;
  end

  // Cycle watchdog
  initial begin
    longint limit;
    limit = 200_000;
    void'($value$plusargs("WATCHDOG=%d", limit));
    wait (cyc > limit);
    $fatal(1, "watchdog: %0d cycles", limit);
  end

endmodule
