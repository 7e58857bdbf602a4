// =============================================================================
// tb_row_gen_model.svh : arbiter, tracker and row-path models of the testbench
// =============================================================================

  // ===========================================================================
  // Tracker and arbiter model
  // ===========================================================================
  // The interval model stands in for cou_timing. Its ready vectors are one
  // cycle old, as the tracker's may be, and the arbiter checks against the
  // current state. The arbiter places the column in its earliest legal
  // phase and a row-class command in the other phase. It holds the ACT offer
  // for runs of cycles, and a first column for single cycles, at random, to
  // model other row-class commands and the column path's window between
  // sequences. It never holds a later column.
  timing_model                                 tm;
  logic        [NUM_PHASES-1:0][NUM_BANKS-1:0] ok_act;
  logic        [NUM_PHASES-1:0][NUM_BANKS-1:0] ok_pre;
  logic        [NUM_PHASES-1:0][NUM_BANKS-1:0] ok_rd;
  logic        [NUM_PHASES-1:0][NUM_BANKS-1:0] ok_wr;
  logic                                        hold_act;
  logic                                        hold_act_force;
  logic                                        hold_first;
  int                                          hold_act_pct;
  int                                          hold_act_len;
  int                                          hold_act_left;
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

    dut_row   = act_cmd.valid && !hold_act && !hold_act_force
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
    hold_first <= ($urandom_range(99) < hold_first_pct);
    if (hold_act_left > 0) begin
      hold_act_left <= hold_act_left - 1;
    end else if ($urandom_range(99) < hold_act_pct) begin
      hold_act      <= 1'b1;
      hold_act_left <= $urandom_range(hold_act_len - 1);
    end else begin
      hold_act <= 1'b0;
    end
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

  // Client row read whose ACT A was granted in the last cycle
  int     start_due;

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

  function automatic int src_count(int src);
    int n;
    n = 0;
    foreach (recs[k]) if (recs[k].src == src && recs[k].stage != STAGE_DONE) n++;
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

  // Activated request of a VBA, or with ACT A the oldest queued request of
  // the VBA with that row, a row write or maintenance row first. Row reads
  // of one block may pass each other, so the start report that follows ACT
  // A of a client row read may name another read of that block, and
  // on_rd_start then swaps the two.
  function automatic int request_of(int vba, int row, bit act_a);
    int found;
    found = -1;
    foreach (recs[k]) begin
      if (recs[k].vba == vba && recs[k].row == row && recs[k].adm_cyc < cyc
          && (act_a ? (recs[k].stage == STAGE_QUEUED) : (recs[k].stage == STAGE_ACT_A))) begin
        if (!act_a || recs[k].write || recs[k].src == MAINT_SRC) return k;
        if (found < 0) found = k;
      end
    end
    return found;
  endfunction

  function automatic bit client_read(int id);
    return !recs[id].write && (recs[id].src != MAINT_SRC);
  endfunction

  // ACT: ACT A belongs to a queued request of its VBA with its row, and
  // ACT B to the request whose ACT A went on that VBA. Rows of one VBA may
  // pass each other, except that a row write follows the older row writes
  // of its block and a row read every row write of its block.
  task automatic on_act(int bank, int row, longint ts);
    int vba;
    int id;
    vba = bank_vba(bank_t'(bank));
    id  = request_of(vba, row, bank == bank_a_of(vba));
    if (id < 0) begin
      fail($sformatf("ACT to bank %0d row %0h with no such row request on VBA %0d", bank, row, vba));
      return;
    end
    if (bank == bank_a_of(vba)) begin
      // A client row read is placed at its last choice, the cycle before
      // its ACT A offer, so it follows the row writes admitted up to then.
      // For other rows only older writes count.
      foreach (recs[k]) begin
        bit before_choice;
        before_choice = (k < id) || (client_read(id) && recs[k].adm_cyc < recs[id].offer_cyc);
        if (k != id && recs[k].vba == vba && recs[k].row == row && recs[k].stage != STAGE_DONE
            && recs[k].write && before_choice) begin
          fail($sformatf("request %0d passed row write %0d of its block", id, k));
        end
      end
      if (vba_started(vba)) begin
        fail($sformatf("ACT A of request %0d while another sequence holds VBA %0d", id, vba));
      end
      if (client_read(id)) begin
        if (recs[id].reported) begin
          fail($sformatf("ACT A of row read %0d after its start was reported", id));
        end
        foreach (recs[k]) begin
          if (k < id && client_read(k) && recs[k].src == recs[id].src
              && recs[k].stage == STAGE_QUEUED) begin
            fail($sformatf("row read %0d of port %0d started ahead of its older row read %0d", id,
                           recs[id].src, k));
          end
        end
        start_due = id;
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

  // The choice of a sequence is seen as the first cycle of its ACT A offer.
  // A returned choice withdraws the offer for at least a cycle.
  int prev_offer_id;

  // Per-cycle checks of the outputs against the model
  // A VBA is owned from the choice of its sequence, seen as the offer of its
  // activates, to its last column. A column request admitted in the cycle
  // of the choice withholds the offer and returns the choice, so the state
  // of its VBA is not checked in that cycle.
  task automatic check_outputs();
    logic       [NUM_VBAS-1:0] pend;
    logic       [NUM_VBAS-1:0] skip;
    logic       [NUM_VBAS-1:0] offered;
    vba_state_e [NUM_VBAS-1:0] state;
    int offer_id;
    pend     = '0;
    skip     = '0;
    offered  = '0;
    state    = {NUM_VBAS{VBA_IDLE}};
    offer_id = -1;
    if (act_cmd.valid && (act_cmd.bank == bank_a_of(bank_vba(act_cmd.bank)))) begin
      offer_id = request_of(bank_vba(act_cmd.bank), int'(act_cmd.row), 1'b1);
    end
    foreach (recs[k]) begin
      bit live;
      live = (recs[k].adm_cyc < cyc) && !(recs[k].stage == STAGE_DONE && recs[k].last_cyc < cyc);
      if (live) begin
        pend[recs[k].vba] = 1'b1;
      end
      if (recs[k].stage != STAGE_QUEUED && recs[k].act_a_cyc < cyc
          && !(recs[k].stage == STAGE_DONE && recs[k].last_cyc < cyc)) begin
        state[recs[k].vba] = recs[k].write ? VBA_WRITING : VBA_READING;
      end
      if (k == offer_id && !offered[recs[k].vba]) begin
        state[recs[k].vba]   = recs[k].write ? VBA_WRITING : VBA_READING;
        offered[recs[k].vba] = 1'b1;
      end
    end
    if (offer_id >= 0 && offer_id != prev_offer_id) begin
      recs[offer_id].offer_cyc = cyc;
      recs[offer_id].offer_rsv = !client_read(offer_id) || rsv_ok_prev[recs[offer_id].src];
    end
    prev_offer_id = offer_id;
    if (adm_valid && !adm.req.row) skip[bank_vba(adm.req.bank)] = 1'b1;
    for (int v = 0; v < NUM_VBAS; v++) begin
      if (block_refreshing[v]) state[v] = VBA_REFRESHING;
      if (skip[v]) state[v] = vba_state[v];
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
    if (rd_start_valid) begin
      on_rd_start();
    end else if (start_due >= 0) begin
      fail($sformatf("no start reported in the cycle after ACT A of row read %0d", start_due));
    end
    start_due = -1;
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
    rsv_ok_prev = rsv_ok;
  endtask

  // A client row read's start is reported exactly once, in the cycle after
  // the grant of its ACT A, when its choice can no longer be returned. It
  // was chosen only while its port could reserve.
  logic [NUM_PORTS-1:0] rsv_ok_prev;

  task automatic on_rd_start();
    int id;
    id = start_due;
    if (id < 0) begin
      fail($sformatf("start reported for port %0d with no ACT A of a row read in the last cycle",
                     rd_start_port));
      return;
    end
    if (recs[id].src != int'(rd_start_port) || recs[id].burst != int'(rd_start_burst)) begin
      int other;
      other = -1;
      foreach (recs[k]) begin
        if (other < 0 && client_read(k) && recs[k].stage == STAGE_QUEUED && recs[k].vba == recs[id].vba
            && recs[k].row == recs[id].row && recs[k].src == int'(rd_start_port)
            && recs[k].burst == int'(rd_start_burst)) begin
          other = k;
        end
      end
      if (other < 0) begin
        fail($sformatf("start of port %0d burst %0d reported after ACT A of request %0d", rd_start_port,
                       rd_start_burst, id));
        return;
      end
      recs[other].stage     = recs[id].stage;
      recs[other].t_a       = recs[id].t_a;
      recs[other].act_a_cyc = recs[id].act_a_cyc;
      recs[other].offer_cyc = recs[id].offer_cyc;
      recs[other].offer_rsv = recs[id].offer_rsv;
      recs[id].stage        = STAGE_QUEUED;
      recs[id].act_a_cyc    = NO_CYCLE;
      start_order[start_order.size()-1] = other;
      id = other;
    end
    if (recs[id].reported) begin
      fail($sformatf("start of request %0d reported twice", id));
    end
    if (!recs[id].offer_rsv) begin
      fail($sformatf("request %0d chosen while port %0d could not reserve", id, rd_start_port));
    end
    recs[id].reported   = 1'b1;
    recs[id].report_cyc = cyc;
  endtask

