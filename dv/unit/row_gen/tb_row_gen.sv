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
    int     burst;
    bit     reported;
    longint report_cyc;
    longint offer_cyc;
    bit     offer_rsv;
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
  logic        [     AGE_W-1:0]                row_age;
  logic        [ NUM_PORTS-1:0]                rsv_ok;
  logic        [ NUM_PORTS-1:0]                promote;
  logic                                        rd_start_valid;
  port_t                                       rd_start_port;
  burst_t                                      rd_start_burst;
  logic        [ NUM_BANKS-1:0]                col_pending;
  logic        [  NUM_VBAS-1:0]                col_held;
  logic                                        train_busy;
  logic                                        token_valid;
  vba_t                                        token_vba;
  row_entry_t  [ROW_QUEUE_N-1:0]               entry;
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
      .i_row_age         (row_age),
      .i_adm_valid       (adm_valid),
      .i_adm             (adm),
      .i_train_busy      (train_busy),
      .i_rsv_ok          (rsv_ok),
      .i_promote         (promote),
      .o_rd_start_valid  (rd_start_valid),
      .o_rd_start_port   (rd_start_port),
      .o_rd_start_burst  (rd_start_burst),
      .i_col_pending     (col_pending),
      .i_col_held        (col_held),
      .o_row_retire_valid(retire_valid),
      .o_row_retire_write(retire_write),
      .o_row_pending     (row_pending),
      .o_vba_state       (vba_state),
      .o_bank_need       (bank_need),
      .o_token_valid     (token_valid),
      .o_token_vba       (token_vba),
      .o_entry           (entry),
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

  // Admission as the arbiter makes it: four entries per direction, any
  // number on one VBA. A row of -1 is drawn at random.
  task automatic admit(bit write, int vba, int src, output int id, input int row = -1);
    rq_t r;
    while (live_count(write) >= ROW_ENTRIES) @(posedge clk);
    r       = '{default: 0};
    r.write = write;
    r.vba   = vba;
    r.row   = (row < 0) ? $urandom_range((1 << ROW_W) - 1) : row;
    r.burst = $urandom_range(31);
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
    adm.req.burst    = burst_t'(r.burst);
    adm.req.word_en  = '1;
    adm.req.probe    = r.probe;
    recs.push_back(r);
    id = recs.size() - 1;
    @(posedge clk);
    #1;
    adm_valid = 1'b0;
    // A column request on the admission port is column work of its VBA for
    // two cycles, until the scheduler would show it as pending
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
  // first columns, and refresh blocking VBAs when asked. With +PORT_RAND the
  // ports' return space and promotions also come and go at random.
  bit rand_stop;

  task automatic t_rand_rows(int count, bit with_refresh);
    rand_stop = 1'b0;
    fork
      begin
        for (int k = 0; k < count; k++) begin
          int id;
          admit(($urandom_range(99) < 40), $urandom_range(NUM_VBAS - 1), pick_src(), id);
          if ($urandom_range(3) == 0) wait_cycles($urandom_range(40));
        end
        rand_stop = 1'b1;
      end
      begin
        if (with_refresh) refresh_driver(count * 40);
      end
      begin
        if ($test$plusargs("PORT_RAND")) begin
          while (!rand_stop) begin
            wait_cycles(1 + $urandom_range(60));
            rsv_ok  <= NUM_PORTS'($urandom);
            promote <= NUM_PORTS'($urandom) & NUM_PORTS'($urandom);
          end
          rsv_ok  <= '1;
          promote <= '0;
        end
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

  // Three candidates where age, weight and credit disagree: an older read of
  // requester 0 (weight 2, no credit left), a read of requester 1 (weight 2,
  // credit) and one of requester 2 (weight 1, credit). The order is credit,
  // then weight, then age: requester 1, then 2, then 0.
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
  // Choice order and aged-row token
  // ===========================================================================
  function automatic int starts_before(int id);
    foreach (start_order[n]) if (start_order[n] == id) return n;
    return -1;
  endfunction

  task automatic check_order(string name, int expect_order[$]);
    if (start_order.size() != expect_order.size()) begin
      fail($sformatf("%s: %0d sequences started, expected %0d", name, start_order.size(),
                     expect_order.size()));
      return;
    end
    foreach (expect_order[n]) begin
      if (start_order[n] != expect_order[n]) begin
        fail($sformatf("%s: start %0d is request %0d, expected %0d", name, n, start_order[n],
                       expect_order[n]));
      end
    end
  endtask

  // Heavy reads of requester 0 keep VBAs 0 to 5 busy. A light read on VBA 7
  // takes the token once it has waited ROW_AGE cycles and then starts within
  // two more sequences, where the weighted round alone would leave it behind
  // up to a round of 15 heavy sequences.
  bit stream_stop;
  bit token_seen;

  task automatic t_token_age();
    weight[0] = 8'd15;
    weight[3] = 8'd1;
    row_age   = AGE_W'(100);
    for (int round = 0; round < 3; round++) begin
      int     light;
      longint waited;
      start_order.delete();
      light       = -1;
      stream_stop = 1'b0;
      token_seen  = 1'b0;
      fork
        begin
          int id;
          int k;
          k = 0;
          while (!stream_stop) begin
            admit(1'b0, k % 6, 0, id);
            if (k == 3) admit(1'b0, 7, 3, light);
            k++;
          end
        end
        begin
          while (light < 0 || recs[light].stage == STAGE_QUEUED) begin
            if (token_valid && token_vba == vba_t'(7)) token_seen = 1'b1;
            @(posedge clk);
          end
          stream_stop = 1'b1;
        end
      join
      drain(8000);
      waited = recs[light].act_a_cyc - recs[light].adm_cyc;
      $display("token_age: round %0d, light read started %0d cycles after admission (ROW_AGE %0d), position %0d",
               round, waited, row_age, starts_before(light));
      if (!token_seen && waited > int'(row_age) + 4) fail("light read never held the token");
      if (waited > int'(row_age) + 3 * SEQ_COLS + 40) begin
        fail($sformatf("light read started %0d cycles after admission", waited));
      end
    end
  endtask

  // A read of requester 1 whose port cannot reserve neither ages nor takes
  // the token and is not chosen. Once the port can reserve it ages from
  // then, and a holder whose port stops reserving loses the token.
  task automatic t_token_rsv();
    int     held;
    int     aged;
    int     id;
    longint opened;
    row_age = AGE_W'(50);
    rsv_ok[1] <= 1'b0;
    admit(1'b0, 2, 1, held);
    for (int k = 0; k < 6; k++) admit(1'b1, k % 2, 0, id);
    for (int n = 0; n < 400; n++) begin
      if (token_valid && token_vba == vba_t'(2)) fail("token held by a read that cannot reserve");
      @(posedge clk);
    end
    if (recs[held].stage != STAGE_QUEUED) fail("read chosen while its port could not reserve");
    opened = cyc;
    rsv_ok[1] <= 1'b1;
    while (recs[held].stage == STAGE_QUEUED) begin
      if (token_valid && token_vba == vba_t'(2) && cyc - opened < 50) begin
        fail("token taken before the read waited ROW_AGE cycles with space");
      end
      @(posedge clk);
    end
    $display("token_rsv: read started %0d cycles after its port could reserve",
             recs[held].act_a_cyc - opened);
    drain(4000);

    // The holder's VBA keeps column work, so it cannot start while it holds
    col_pending[bank_a_of(3)] <= 1'b1;
    admit(1'b0, 3, 1, aged);
    while (!(token_valid && token_vba == vba_t'(3))) begin
      if (cyc - recs[aged].adm_cyc > 200) begin
        fail("read never took the token");
        break;
      end
      @(posedge clk);
    end
    rsv_ok[1] <= 1'b0;
    wait_cycles(2);
    if (token_valid && token_vba == vba_t'(3)) fail("token kept by a read that cannot reserve");
    wait_cycles(20);
    if (recs[aged].stage != STAGE_QUEUED) fail("read chosen beside pending column work");
    col_pending[bank_a_of(3)] <= 1'b0;
    rsv_ok[1] <= 1'b1;
    drain(4000);
  endtask

  // A promoted read goes ahead of heavier rows: it is the next sequence
  // chosen, so at most the running one and the one already chosen start
  // between the promotion and it
  task automatic t_promote();
    weight[0] = 8'd15;
    weight[2] = 8'd1;
    row_age   = '1;
    for (int round = 0; round < 3; round++) begin
      int     light;
      int     at_promote;
      start_order.delete();
      light       = -1;
      stream_stop = 1'b0;
      fork
        begin
          int id;
          int k;
          k = 0;
          while (!stream_stop) begin
            admit(1'b0, k % 6, 0, id);
            if (k == 2) admit(1'b0, 6, 2, light);
            k++;
          end
        end
        begin
          while (start_order.size() < 4) @(posedge clk);
          if (recs[light].stage != STAGE_QUEUED) fail("light read started before the test");
          at_promote = start_order.size();
          promote[2] <= 1'b1;
          while (recs[light].stage == STAGE_QUEUED) @(posedge clk);
          promote[2]  <= 1'b0;
          stream_stop = 1'b1;
        end
      join
      drain(8000);
      $display("promote: round %0d, promoted at %0d starts, started at position %0d", round,
               at_promote, starts_before(light));
      if (starts_before(light) > at_promote + 2) fail("promoted read not chosen next");
    end
  endtask

  // A promotion takes the port's unstarted row reads ahead of the weighted
  // round, and the rows that they must follow go with them in age order: a
  // light read, then a light write of another port, then a second read of
  // the first port that must follow that write, all against a heavy stream
  task automatic t_promote_block();
    weight[0] = 8'd15;
    weight[2] = 8'd1;
    weight[3] = 8'd1;
    row_age   = '1;
    for (int round = 0; round < 3; round++) begin
      int first_rd;
      int other_wr;
      int second_rd;
      int at_promote;
      start_order.delete();
      stream_stop = 1'b0;
      fork
        begin
          int id;
          int k;
          k = 0;
          while (!stream_stop) begin
            admit(1'b0, k % 6, 0, id);
            if (k == 2) begin
              admit(1'b0, 6, 2, first_rd);
              admit(1'b1, 7, 3, other_wr, 500 + round);
              admit(1'b0, 7, 2, second_rd, 500 + round);
            end
            k++;
          end
        end
        begin
          while (start_order.size() < 6) @(posedge clk);
          if (recs[second_rd].stage != STAGE_QUEUED) fail("promoted read started before the test");
          at_promote = start_order.size();
          promote[2] <= 1'b1;
          while (recs[second_rd].stage == STAGE_QUEUED) @(posedge clk);
          promote[2]  <= 1'b0;
          stream_stop = 1'b1;
        end
      join
      drain(8000);
      $display("promote_block: round %0d, promoted at %0d, read %0d, write %0d, second read %0d",
               round, at_promote, starts_before(first_rd), starts_before(other_wr),
               starts_before(second_rd));
      if (starts_before(second_rd) > at_promote + 4) fail("promoted rows not chosen next");
      if (!(starts_before(other_wr) < starts_before(second_rd))) fail("read passed a row write");
    end
  endtask

  // Rows of one VBA follow the weighted order: the heavy requester's row
  // passes two older light rows on VBA 5
  task automatic t_vba_weighted();
    int filler;
    int light_a;
    int light_b;
    int heavy;
    weight[0] = 8'd8;
    weight[1] = 8'd1;
    weight[2] = 8'd1;
    weight[3] = 8'd1;
    row_age   = '1;
    for (int round = 0; round < 3; round++) begin
      start_order.delete();
      admit(1'b0, 0, 3, filler);
      while (recs[filler].stage == STAGE_QUEUED) @(posedge clk);
      admit(1'b0, 5, 1, light_a);
      admit(1'b0, 5, 2, light_b);
      admit(1'b0, 5, 0, heavy);
      drain(3000);
      check_order("vba_weighted", '{filler, heavy, light_a, light_b});
    end
  endtask

  // Admission order binds rows of one 4 KB block with a row write among
  // them, and no other rows: a heavy read behind a light write of its block
  // waits, while a heavy read of another block of the VBA and a heavy read
  // behind a light read of its block pass. The heavy reads come from two
  // ports, because a port's own reads start in its order.
  task automatic t_block_order();
    int filler;
    int wr_light;
    int rd_bound;
    int rd_free;
    int rd_light;
    int rd_pass;
    weight[0] = 8'd8;
    weight[1] = 8'd1;
    weight[2] = 8'd8;
    weight[3] = 8'd1;
    row_age   = '1;
    for (int round = 0; round < 3; round++) begin
      start_order.delete();
      admit(1'b0, 0, 3, filler);
      while (recs[filler].stage == STAGE_QUEUED) @(posedge clk);
      admit(1'b1, 5, 1, wr_light, 100 + round);
      admit(1'b0, 5, 0, rd_bound, 100 + round);
      admit(1'b0, 5, 2, rd_free, 200 + round);
      drain(4000);
      check_order("block_order write", '{filler, rd_free, wr_light, rd_bound});

      start_order.delete();
      admit(1'b0, 0, 3, filler);
      while (recs[filler].stage == STAGE_QUEUED) @(posedge clk);
      admit(1'b0, 6, 1, rd_light, 300 + round);
      admit(1'b0, 6, 0, rd_pass, 300 + round);
      drain(3000);
      check_order("block_order read", '{filler, rd_pass, rd_light});

      // Another port's row write goes ahead of an older row read of its
      // block, however heavy the read
      start_order.delete();
      admit(1'b0, 0, 3, filler);
      while (recs[filler].stage == STAGE_QUEUED) @(posedge clk);
      admit(1'b0, 5, 2, rd_bound, 400 + round);
      admit(1'b1, 5, 1, wr_light, 400 + round);
      drain(4000);
      check_order("block_order younger write", '{filler, wr_light, rd_bound});
    end
  endtask

  // Column work on a VBA keeps its rows from being chosen, and a column head
  // held by the row path does too
  task automatic t_col_work();
    int     busy;
    int     other;
    int     held;
    row_age = AGE_W'(60);
    col_pending[bank_b_of(4)] <= 1'b1;
    admit(1'b0, 4, 1, busy);
    admit(1'b0, 3, 2, other);
    wait_cycles(300);
    if (recs[busy].stage != STAGE_QUEUED) fail("row chosen beside pending column work");
    if (recs[other].stage != STAGE_DONE) fail("column work on one VBA held back another");
    col_pending[bank_b_of(4)] <= 1'b0;
    drain(2000);

    col_held[4] <= 1'b1;
    admit(1'b1, 4, 2, held);
    wait_cycles(300);
    if (recs[held].stage != STAGE_QUEUED) fail("row chosen beside a held column head");
    col_held[4] <= 1'b0;
    drain(2000);
  endtask

  // The token is not taken over a column head that waits for the VBA of the
  // oldest aged row, and stays free while the head waits, so a younger aged
  // row does not take it either. A token taken before the head began to
  // wait is kept, and its holder is chosen beside the head.
  task automatic t_token_wait();
    int  waited;
    int  younger;
    int  holder;
    bit  seen;
    row_age = AGE_W'(60);
    for (int round = 0; round < 3; round++) begin
      col_held[4] <= 1'b1;
      col_pending[bank_a_of(3)] <= 1'b1;
      admit(1'b0, 4, 1, waited);
      admit(1'b1, 3, 2, younger);
      seen = 1'b0;
      repeat (4 * int'(row_age)) begin
        @(posedge clk);
        if (token_valid) seen = 1'b1;
      end
      if (seen) fail("token taken while a column head waits on the oldest aged row");
      if (recs[waited].stage != STAGE_QUEUED) fail("row chosen beside a waiting column head");
      if (recs[younger].stage != STAGE_QUEUED) fail("row chosen beside pending column work");
      col_held[4] <= 1'b0;
      while (recs[waited].stage == STAGE_QUEUED) @(posedge clk);
      col_pending[bank_a_of(3)] <= 1'b0;
      drain(3000);

      col_pending[bank_b_of(4)] <= 1'b1;
      admit(1'b0, 4, 3, holder);
      while (!(token_valid && token_vba == vba_t'(4))) begin
        if (cyc - recs[holder].adm_cyc > int'(row_age) + 40) begin
          fail("aged row never took the token");
          break;
        end
        @(posedge clk);
      end
      col_held[4] <= 1'b1;
      col_pending[bank_b_of(4)] <= 1'b0;
      wait_cycles(40);
      if (recs[holder].stage == STAGE_QUEUED) fail("token holder not chosen beside a waiting head");
      col_held[4] <= 1'b0;
      drain(3000);
    end
  endtask

  // Requests on one VBA are spaced by tR2RS or tW2WS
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

  // While training runs no row is chosen. The chosen and running sequences
  // finish, the other rows stay queued and ask no bank closed, and they
  // start once training ends.
  function automatic logic [NUM_VBAS-1:0] owned_now();
    logic [NUM_VBAS-1:0] owned;
    for (int v = 0; v < NUM_VBAS; v++) owned[v] = vba_state[v] inside {VBA_READING, VBA_WRITING};
    return owned;
  endfunction

  task automatic t_train_hold();
    for (int round = 0; round < 6; round++) begin
      int id;
      int queued;
      int bank;
      logic [NUM_VBAS-1:0] owned;
      for (int k = 0; k < 6; k++) begin
        admit(($urandom_range(99) < 40), $urandom_range(NUM_VBAS - 1), pick_src(), id);
      end
      wait_cycles($urandom_range(150));
      #1;
      train_busy = 1'b1;
      @(posedge clk);
      owned = owned_now();

      // An open bank of a VBA with a queued row, as a training access leaves it
      bank = -1;
      foreach (recs[k]) begin
        if (bank < 0 && recs[k].stage == STAGE_QUEUED && !owned[recs[k].vba]) begin
          bank = bank_a_of(recs[k].vba);
        end
      end
      if (bank >= 0) begin
        cp_cmd <= '{valid: 1'b1, kind: CMD_ACT, bank: bank_t'(bank), row: row_t'(round)};
        while (!cp_open[bank]) @(posedge clk);
        cp_cmd <= '0;
      end

      repeat (1500) begin
        @(posedge clk);
        if ((owned_now() & ~owned) != '0) begin
          fail($sformatf("row chosen while training runs, owned %b", owned_now()));
        end
        owned = owned & owned_now();
        if (bank_need != '0) fail("bank asked closed for a queued row while training runs");
      end
      if (owned != '0) fail("a chosen or running sequence did not finish while training ran");
      queued = 0;
      foreach (recs[k]) if (recs[k].stage == STAGE_QUEUED) queued++;
      if ((queued != 0) != (row_pending != '0)) fail("queued rows not kept while training runs");
      $display("round %0d: %0d rows held queued through training", round, queued);

      if (bank >= 0) begin
        cp_cmd <= '{valid: 1'b1, kind: CMD_PRE, bank: bank_t'(bank), row: '0};
        while (cp_open[bank]) @(posedge clk);
        cp_cmd <= '0;
      end
      #1;
      train_busy = 1'b0;
      drain(20000);
    end
  endtask

  // Training drops the token and no row takes it while training runs. The
  // waits go on counting, so once training ends the oldest aged row takes
  // the token at once, unless a column head waits for its VBA, in which case
  // the token stays free until that head has been admitted.
  task automatic token_check_free(int cycles, string what);
    repeat (cycles) begin
      @(posedge clk);
      #1;
      if (token_valid) begin
        fail($sformatf("token held on VBA %0d %s", token_vba, what));
        return;
      end
    end
  endtask

  task automatic token_expect(int vba, int limit, string what);
    longint from;
    from = cyc;
    #1;
    while (!(token_valid && token_vba == vba_t'(vba))) begin
      if (cyc - from > limit) begin
        fail($sformatf("token not on VBA %0d within %0d cycles %s", vba, limit, what));
        return;
      end
      @(posedge clk);
      #1;
    end
    $display("token_train: token on VBA %0d %0d cycles %s", vba, cyc - from, what);
  endtask

  task automatic t_token_train();
    row_age = AGE_W'(60);
    for (int round = 0; round < 3; round++) begin
      int holder;
      int younger;
      int late;
      int train_len;
      train_len = 3 * int'(row_age) + $urandom_range(100);

      // The holder cannot start while its VBA has column work
      col_pending[bank_a_of(3)] <= 1'b1;
      col_pending[bank_b_of(5)] <= 1'b1;
      admit(1'b0, 3, 1, holder);
      token_expect(3, int'(row_age) + 40, "before training");
      admit(1'b1, 5, 2, younger);

      // Training starts: the token is gone from the next cycle and stays free
      #1;
      train_busy = 1'b1;
      @(posedge clk);
      token_check_free(train_len, "while training runs");

      // A column head waits for the holder's VBA as training ends, so the
      // token stays free for the head and the younger aged row does not
      // take it either
      col_held[3] <= 1'b1;
      @(posedge clk);
      #1;
      train_busy = 1'b0;
      token_check_free(2 * int'(row_age), "while a column head waits for VBA 3");
      if (recs[holder].stage != STAGE_QUEUED) fail("row chosen beside a waiting column head");

      // Once the head is admitted the holder, still the oldest aged row,
      // takes the token again with no new wait
      col_held[3] <= 1'b0;
      @(posedge clk);
      token_expect(3, 4, "after the column head");
      col_pending[bank_a_of(3)] <= 1'b0;
      while (recs[holder].stage == STAGE_QUEUED) @(posedge clk);
      token_expect(5, 4, "after the holder was chosen");
      col_pending[bank_b_of(5)] <= 1'b0;
      drain(4000);

      // A row admitted just before training ages through it and takes the
      // token as soon as training ends
      col_pending[bank_b_of(6)] <= 1'b1;
      admit(1'b0, 6, 3, late);
      wait_cycles($urandom_range(10));
      #1;
      train_busy = 1'b1;
      @(posedge clk);
      token_check_free(train_len, "while training runs");
      #1;
      train_busy = 1'b0;
      token_expect(6, 4, "after training");
      col_pending[bank_b_of(6)] <= 1'b0;
      drain(4000);
    end
  endtask

  // ===========================================================================
  // Returned choices
  // ===========================================================================
  // Waits, driving just after the edge, until ACT A of the VBA is offered
  task automatic wait_offer(int vba, int limit, string what);
    longint start;
    start = cyc;
    while (!(act_cmd.valid && (act_cmd.bank == bank_t'(bank_a_of(vba))))) begin
      if (cyc - start > limit) begin
        fail($sformatf("%s: no ACT A offer on VBA %0d in %0d cycles", what, vba, limit));
        return;
      end
      @(posedge clk);
      #1;
    end
  endtask

  // A column request of another requester admitted to the VBA
  task automatic admit_column(int vba, int src);
    adm_valid        = 1'b1;
    adm              = '0;
    adm.src          = req_id_t'(src);
    adm.req.bank     = bank_t'(bank_a_of(vba));
    adm.req.row_addr = row_t'($urandom_range((1 << ROW_W) - 1));
    @(posedge clk);
    #1;
    adm_valid = 1'b0;
  endtask

  // A client row read is chosen while its ACT A is held, and the choice is
  // returned by a column admission to its VBA or by refresh blocking the
  // VBA. Its port must see no start until ACT A is granted, and the port's
  // younger row read must not be chosen while the older one waits. Each row
  // read starts once, in the cycle after its ACT A.
  task automatic t_choice_return(bit by_refresh);
    for (int round = 0; round < 4; round++) begin
      int vba;
      int other;
      int first;
      int second;
      vba            = 1 + 2 * round;
      other          = (vba + 4) % NUM_VBAS;
      hold_act_force = 1'b1;
      admit(1'b0, vba, round, first);
      admit(1'b0, other, round, second);
      wait_offer(vba, 50, "first choice");
      wait_cycles(4);
      #1;
      if (recs[first].reported) fail($sformatf("request %0d reported while ACT A is held", first));

      if (by_refresh) begin
        ref_block[vba] = 1'b1;
      end else begin
        admit_column(vba, (round + 1) % NUM_PORTS);
      end
      wait_cycles(1);
      #1;
      if (act_cmd.valid && (act_cmd.bank == bank_t'(bank_a_of(vba)))) begin
        fail($sformatf("ACT A offer on VBA %0d kept after its choice was returned", vba));
      end

      for (int n = 0; n < 30; n++) begin
        if (act_cmd.valid && (act_cmd.bank == bank_t'(bank_a_of(other)))) begin
          fail($sformatf("row read %0d chosen while the older row read %0d of its port waits",
                         second, first));
        end
        if (recs[first].reported) begin
          fail($sformatf("request %0d reported before its ACT A", first));
        end
        @(posedge clk);
        #1;
      end

      ref_block[vba] = 1'b0;
      hold_act_force = 1'b0;
      drain(3000);
      foreach (recs[k]) begin
        if (client_read(k) && !recs[k].reported) begin
          fail($sformatf("row read %0d ran without a start report", k));
        end
        if (client_read(k) && recs[k].reported && recs[k].report_cyc != recs[k].act_a_cyc + 1) begin
          fail($sformatf("row read %0d reported at cycle %0d, ACT A at %0d", k, recs[k].report_cyc,
                         recs[k].act_a_cyc));
        end
      end
    end
  endtask

  // ===========================================================================
  // Weight lowered under queued rows
  // ===========================================================================
  // Stops the producer of t_weight_lower, kept at module level like
  // rounds_stop
  bit lower_stop;

  // Every client requester keeps two rows queued while the weights are
  // lowered, each write made while the requester's round credit lies above
  // twice the new weight. The credit must follow the new weight at once
  // (a_credit_limit) and every row must run.
  task automatic t_weight_lower();
    int src_list[4];
    int from_list[4];
    int to_list[4];
    src_list  = '{1, 2, 3, 0};
    from_list = '{8, 8, 1, 8};
    to_list   = '{3, 2, 0, 1};
    for (int r = 0; r < NUM_PORTS; r++) weight[r] = 8'd8;
    lower_stop = 1'b0;
    fork
      begin
        int next_vba[NUM_PORTS];
        int id;
        bit sent;
        next_vba = '{default: 0};
        while (!lower_stop) begin
          sent = 1'b0;
          for (int src = 0; src < NUM_PORTS; src++) begin
            if (src_count(src) < 2) begin
              admit($urandom_range(1), 2 * src + next_vba[src], src, id);
              next_vba[src] = (next_vba[src] + 1) % 2;
              sent = 1'b1;
            end
          end
          if (!sent) @(posedge clk);
        end
      end
    join_none
    foreach (src_list[n]) begin
      longint start;
      int     src;
      src = src_list[n];
      weight[src] = 8'(from_list[n]);
      wait_cycles(100);
      start = cyc;
      while (int'(u_dut.u_queue.credit_r[src]) <= 2 * to_list[n]) begin
        if (cyc - start > 5000) begin
          fail($sformatf("credit of requester %0d never above %0d", src, 2 * to_list[n]));
          break;
        end
        @(posedge clk);
      end
      #1;
      weight[src] = 8'(to_list[n]);
      wait_cycles(300);
    end
    lower_stop = 1'b1;
    drain(8000);
  endtask

  // The DRAM model restarts too, since the unit test has no recovery PREA
  task automatic model_reset();
    recs.delete();
    tm.reset();
    cur           = -1;
    adm_seen      = 0;
    start_due     = -1;
    prev_offer_id = -1;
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
    hold_act_force = 1'b0;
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
    row_age              = AGE_W'(512);
    rsv_ok               = '1;
    promote              = '0;
    col_pending          = '0;
    col_held             = '0;
    train_busy           = 1'b0;
    if ($value$plusargs("ROW_AGE=%d", value)) row_age = AGE_W'(value);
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
      "weighted_rounds": t_weighted_rounds();
      "choice_cycle":    t_choice_cycle();
      "token_age":       t_token_age();
      "token_rsv":       t_token_rsv();
      "promote":         t_promote();
      "vba_weighted":    t_vba_weighted();
      "block_order":     t_block_order();
      "col_work":        t_col_work();
      "token_wait":      t_token_wait();
      "promote_block":   t_promote_block();
      "same_vba":        t_same_vba();
      "bank_need":       t_bank_need();
      "ref_block":       t_ref_block();
      "reset_mid":       t_reset_mid();
      "train_hold":      t_train_hold();
      "token_train":     t_token_train();
      "clash_return":    t_choice_return(1'b0);
      "refresh_return":  t_choice_return(1'b1);
      "weight_lower":    t_weight_lower();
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
