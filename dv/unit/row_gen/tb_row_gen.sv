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
  logic        [  NUM_VBAS-1:0]                vba_full;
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
  logic        [  NUM_VBAS-1:0]                col_claim;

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
      .i_col_claim       (col_claim),
      .o_row_retire_valid(retire_valid),
      .o_row_retire_write(retire_write),
      .o_row_pending     (row_pending),
      .o_vba_full        (vba_full),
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

  `include "tb_row_gen_model.svh"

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

  // Stops the producer of t_weighted_rounds. It is kept at module level
  // because a process forked from a task may hold a copy of a local.
  bit rounds_stop;

  // Requesters of weight 3 and 1 keep two reads each queued on VBAs of their
  // own, as a port does with its return buffer. The weight-3 requester must
  // start three of every four sequences.
  task automatic t_weighted_rounds();
    localparam int SEQS = 160;
    localparam real TOLERANCE = 0.05;
    int  heavy_starts;
    int  light_starts;
    real share;
    weight[0]   = 8'd3;
    weight[1]   = 8'd1;
    rounds_stop = 1'b0;
    fork
      begin
        int next_vba[2];
        int id;
        bit sent;
        next_vba = '{0, 0};
        while (!rounds_stop) begin
          sent = 1'b0;
          for (int src = 0; src < 2; src++) begin
            if (src_count(src) < 2) begin
              admit(1'b0, 4 * src + next_vba[src], src, id);
              next_vba[src] = (next_vba[src] + 1) % 4;
              sent = 1'b1;
            end
          end
          if (!sent) @(posedge clk);
        end
      end
    join_none
    while (start_order.size() < SEQS + 8) @(posedge clk);
    rounds_stop = 1'b1;
    drain(4000);
    heavy_starts = 0;
    light_starts = 0;
    for (int n = 8; n < SEQS + 8; n++) begin
      if (recs[start_order[n]].src == 0) heavy_starts++;
      else light_starts++;
    end
    share = real'(heavy_starts) / real'(heavy_starts + light_starts);
    $display(
        "weighted_rounds: weight 3 started %0d and weight 1 %0d of %0d sequences, share %.3f against 0.750",
        heavy_starts, light_starts, SEQS, share);
    if (share > 0.75 + TOLERANCE || share < 0.75 - TOLERANCE) begin
      fail($sformatf(
           "weight-3 share of sequences: expected 0.750 +/- %.3f, seen %.3f", TOLERANCE, share));
    end
  endtask

  // Three candidates whose pairwise order is a cycle under the first order:
  // an older read of requester 0 (weight 2, no credit left) goes ahead of a
  // read of requester 1 (weight 2, credit) by age, that one ahead of a read
  // of requester 2 (weight 1, credit) by weight, and that one ahead of the
  // first by credit. One of them must still be chosen, by the fallback
  // order of credit, weight and age: requester 1, then 2, then 0.
  task automatic t_choice_cycle();
    int filler;
    int id_a;
    int id_b;
    int id_c;
    int id;
    int expect_order[$];
    weight[0] = 8'd2;
    weight[1] = 8'd2;
    weight[2] = 8'd1;
    // The first pick ends the empty round, and the second uses requester 0's
    // last credit, so requester 0 has none while 1 and 2 have theirs
    admit(1'b0, 0, 0, id);
    drain(1000);
    admit(1'b0, 1, 0, id);
    drain(1000);
    // A sequence of requester 3 runs while the three arrive
    start_order.delete();
    admit(1'b0, 5, 3, filler);
    while (recs[filler].stage == STAGE_QUEUED) @(posedge clk);
    admit(1'b0, 2, 0, id_a);
    admit(1'b0, 3, 1, id_b);
    admit(1'b0, 4, 2, id_c);
    drain(3000);
    expect_order = '{filler, id_b, id_c, id_a};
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
    $display("choice_cycle: started %p, expected %p", start_order, expect_order);
  endtask

  // ===========================================================================
  // Claimed VBAs
  // ===========================================================================
  function automatic int starts_before(int id);
    foreach (start_order[n]) if (start_order[n] == id) return n;
    return -1;
  endfunction

  // Two light reads on VBA 7 are claimed while heavier reads and writes of
  // requester 0, with credit left, wait beside them. The claimed reads must
  // be the next two sequences, apart from one sequence that may run while
  // VBA 7 precharges after the first. Without the claim they would go last.
  task automatic t_claim_first();
    weight[0] = 8'd8;
    weight[1] = 8'd1;
    for (int round = 0; round < 3; round++) begin
      int running;
      int claimed_a;
      int claimed_b;
      int heavy[$];
      int id;
      int pos_a;
      int pos_b;
      int pos_run;
      heavy.delete();
      start_order.delete();
      admit(1'b0, 0, 0, running);
      while (recs[running].stage == STAGE_QUEUED) @(posedge clk);
      admit(1'b0, 7, 1, claimed_a);
      admit(1'b0, 7, 1, claimed_b);
      admit(1'b0, 1, 0, id);
      heavy.push_back(id);
      for (int v = 2; v < 6; v++) begin
        admit(1'b1, v, 0, id);
        heavy.push_back(id);
      end
      if (start_order.size() != 1 || recs[running].ncols > SEQ_COLS / 2) begin
        fail("claim stimulus too late: the next sequence may already be chosen");
      end
      col_claim[7] <= 1'b1;
      while (recs[claimed_b].stage == STAGE_QUEUED) @(posedge clk);
      col_claim[7] <= 1'b0;
      drain(5000);

      pos_run = starts_before(running);
      pos_a   = starts_before(claimed_a);
      pos_b   = starts_before(claimed_b);
      $display("claim_first: round %0d, claimed reads started at positions %0d and %0d", round,
               pos_a, pos_b);
      if (pos_run != 0) fail("running sequence not first");
      if (pos_a != 1)
        fail($sformatf("first claimed read started at position %0d, expected 1", pos_a));
      if (pos_b < pos_a || pos_b > pos_a + 2) begin
        fail($sformatf(
             "second claimed read started at position %0d, expected %0d or %0d",
             pos_b,
             pos_a + 1,
             pos_a + 2
             ));
      end
      foreach (heavy[k]) begin
        if (starts_before(heavy[k]) < 0) fail($sformatf("request %0d never started", heavy[k]));
      end
    end
  endtask

  // A light read on VBA 7 is passed PASS_LIMIT times by reads of weight 15
  // and becomes overdue. A younger light write on VBA 6 is then admitted and
  // claimed, and must start before the overdue read. Age order would put the
  // read first.
  bit overdue_stop;

  task automatic t_claim_overdue();
    weight[0] = 8'd15;
    weight[3] = 8'd1;
    weight[4] = 8'd1;
    for (int round = 0; round < 2; round++) begin
      int light;
      int claimed;
      int pos_light;
      int pos_claimed;
      start_order.delete();
      light        = -1;
      overdue_stop = 1'b0;
      claimed      = -1;
      fork
        begin
          int id;
          int k;
          k = 0;
          while (!overdue_stop) begin
            admit(1'b0, k % 6, 0, id);
            if (k == 3) admit(1'b0, 7, 3, light);
            k++;
          end
        end
        begin
          // The queue's pass count only times the stimulus here
          while (!light_overdue()) begin
            if (light >= 0 && recs[light].stage != STAGE_QUEUED) break;
            @(posedge clk);
          end
          if (light < 0 || recs[light].stage != STAGE_QUEUED) begin
            fail("light read started before it was overdue");
          end
          admit(1'b1, 6, 4, claimed);
          col_claim[6] <= 1'b1;
          while (recs[claimed].stage == STAGE_QUEUED) @(posedge clk);
          col_claim[6] <= 1'b0;
          overdue_stop = 1'b1;
        end
      join
      drain(8000);
      pos_light   = starts_before(light);
      pos_claimed = starts_before(claimed);
      $display("claim_overdue: round %0d, overdue read at position %0d, claimed write at %0d",
               round, pos_light, pos_claimed);
      if (pos_light < 0 || pos_claimed < 0) fail("a light request never started");
      else if (pos_claimed > pos_light) fail("overdue read went ahead of a claimed row");
    end
  endtask

  // A queued row on VBA 7 has reached PASS_LIMIT
  function automatic bit light_overdue();
    for (int e = 0; e < 2 * ROW_ENTRIES; e++) begin
      if (u_dut.u_queue.valid_r[e] && (u_dut.u_queue.vba_r[e] == vba_t'(7))
          && (u_dut.u_queue.pass_r[e] == PASS_LIMIT)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Two requests on one VBA run in admission order, spaced by tR2RS or tW2WS
  task automatic t_same_vba();
    int id;
    space_over_max = 0;
    for (int k = 0; k < 12; k++) begin
      admit(bit'(k / 4 % 2), 5, k % NUM_REQS, id);
    end
    drain(20000);
    $display("same_vba: ACT A at most %0d tCK after its spacing ran out", space_over_max);
    if (hold_act_pct == 0 && int'(timing.t_r2rs) > 120 && space_over_max > SPACE_SLACK_TCK) begin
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
    hold_act_len   = 1;
    hold_act_left  = 0;
    hold_act       = 1'b0;
    if ($value$plusargs("HOLD_ACT=%d", value)) hold_act_pct = value;
    if ($value$plusargs("HOLD_ACT_LEN=%d", value)) hold_act_len = value;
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
    col_claim            = '0;
    model_reset();
    monitor_on = 1'b1;
    wait_cycles(5);
    rst_n <= 1'b1;
    wait_cycles(2);

    case (test)
      "single":          t_single();
      "rand_rows":       t_rand_rows(300, 1'b0);
      "rand_refresh":    t_rand_rows(300, 1'b1);
      "pipeline_rd":     t_pipeline(1'b0, 1'b0, 48);
      "pipeline_wr":     t_pipeline(1'b1, 1'b0, 48);
      "pipeline_mix":    t_pipeline(1'b0, 1'b1, 48);
      "weighted":        t_weighted();
      "pass_limit":      t_pass_limit();
      "weighted_rounds": t_weighted_rounds();
      "choice_cycle":    t_choice_cycle();
      "claim_first":     t_claim_first();
      "claim_overdue":   t_claim_overdue();
      "same_vba":        t_same_vba();
      "bank_need":       t_bank_need();
      "ref_block":       t_ref_block();
      "reset_mid":       t_reset_mid();
      default:           $fatal(1, "unknown test %s", test);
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
