// =============================================================================
// tb_qos_arb.sv : unit testbench of the channel QoS admission
// =============================================================================

module tb_qos_arb;
  import cou_pkg::*;
  import qos_arb_model_pkg::*;

  // ===========================================================================
  // Parameters
  // ===========================================================================
  localparam int WINDOW = 100_000;
  localparam int ROW_SEQ = 64;
  localparam int ROW_QUEUE = 4;
  localparam int WATCHDOG = 2_000_000;
  localparam real SHARE_TOL = 0.05;
  localparam int DEBT_WAITS_MIN = 100;

  // ===========================================================================
  // Types
  // ===========================================================================
  typedef struct {
    int src;
    bit row;
    bit write;
    int bank;
    int row_addr;
    int admit;
    int start;
    int ready;
  } entry_t;

  // ===========================================================================
  // DUT
  // ===========================================================================
  logic                                   clk;
  logic                                   rst_n;
  qos_cfg_t                               cfg;
  logic                                   admit_en;
  logic                                   train_active;
  logic     [ NUM_REQS-1:0]               req_valid;
  req_t     [ NUM_REQS-1:0]               req;
  logic     [ NUM_REQS-1:0]               req_grant;
  logic                                   adm_valid;
  adm_t                                   adm;
  logic                                   rd_retire_valid;
  req_id_t                                rd_retire_src;
  logic                                   wr_retire_valid;
  req_id_t                                wr_retire_src;
  logic                                   row_retire_valid;
  logic                                   row_retire_write;
  vba_state_e [NUM_VBAS-1:0]              vba_state;
  logic                                   token_valid;
  vba_t                                   token_vba;
  row_entry_t [ROW_QUEUE_N-1:0]           row_entry;
  logic     [ NUM_VBAS-1:0]               vba_block;
  logic     [   NUM_PC-1:0][NUM_VBAS-1:0] col_held;
  row_credit_t [NUM_REQS-1:0]             row_credit;
  logic     [NUM_PORTS-1:0]               row_rd_wait;

  // The other pseudo-channel, which shares the deficits. Its heads are
  // column reads, retired by a simple back end below.
  logic     [ NUM_REQS-1:0]               other_valid;
  req_t     [ NUM_REQS-1:0]               other_req;
  logic     [ NUM_REQS-1:0]               other_grant;
  logic                                   other_adm_valid;
  adm_t                                   other_adm;
  logic                                   other_retire_valid;
  req_id_t                                other_retire_src;

  logic     [   NUM_PC-1:0][NUM_REQS-1:0] all_valid;
  req_t     [   NUM_PC-1:0][NUM_REQS-1:0] all_req;
  logic     [   NUM_PC-1:0][NUM_REQS-1:0] all_grant;
  logic     [   NUM_PC-1:0]               all_adm_valid;
  adm_t     [   NUM_PC-1:0]               all_adm;

  assign all_valid       = {other_valid, req_valid};
  assign all_req         = {other_req, req};
  assign req_grant       = all_grant[0];
  assign other_grant     = all_grant[1];
  assign adm_valid       = all_adm_valid[0];
  assign adm             = all_adm[0];
  assign other_adm_valid = all_adm_valid[1];
  assign other_adm       = all_adm[1];

  cou_qos u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_cfg             (cfg),
      .i_admit_en        (admit_en),
      .i_train_active    (train_active),
      .i_req_valid       (all_valid),
      .i_req             (all_req),
      .o_req_grant       (all_grant),
      .o_adm_valid       (all_adm_valid),
      .o_adm             (all_adm),
      .i_rd_retire_valid ({other_retire_valid, rd_retire_valid}),
      .i_rd_retire_src   ({other_retire_src, rd_retire_src}),
      .i_wr_retire_valid ({1'b0, wr_retire_valid}),
      .i_wr_retire_src   ({req_id_t'(0), wr_retire_src}),
      .i_row_retire_valid({1'b0, row_retire_valid}),
      .i_row_retire_write({1'b0, row_retire_write}),
      .i_vba_state       ({{NUM_VBAS{VBA_IDLE}}, vba_state}),
      .i_token_valid     ({1'b0, token_valid}),
      .i_token_vba       ({vba_t'(0), token_vba}),
      .i_entry           ({{ROW_QUEUE_N{row_entry_t'(0)}}, row_entry}),
      .i_row_credit      ({{NUM_REQS{row_credit_t'(0)}}, row_credit}),
      .i_row_rd_wait     ({NUM_PORTS'(0), row_rd_wait}),
      .i_vba_block       ({NUM_VBAS'(0), vba_block}),
      .o_col_held        (col_held)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ===========================================================================
  // Testbench state
  // ===========================================================================
  string                        test_name;
  qos_arb_model                 model;
  arb_in_t                      cur_in;
  int                           cycle;
  bit                           running;
  int                           errors;
  int                           last_grant;
  req_t                         last_grant_req;

  // Values the stimulus sets for the next cycle
  qos_cfg_t                     cfg_next;
  bit                           admit_next;
  bit                           train_next;

  // Sources
  req_t                         srcq                  [NUM_REQS] [$];
  int                           head_since            [NUM_REQS];

  // Back end
  entry_t                       rd_list               [       $];
  entry_t                       wr_list               [       $];
  entry_t                       row_list              [       $];
  int                           token_age;
  bit                           rows_free;
  int                           row_len;
  int                           token_idx;
  int                           row_addr_span;
  int                           row_start_max;
  int                           token_holds;
  int                           block_holds;
  int                           row_block_holds;
  int                           owned_holds;
  int                           keep_holds;
  int                           col_hold_min;
  int                           col_hold_max;
  int                           retire_pct;

  // Row round of the stand-in, which the test may fix instead, rows held
  // back from starting, and a queued row read of one port to drop
  int                           round_credit          [NUM_REQS];
  bit                           credit_fixed;
  int                           fixed_credit          [NUM_REQS];
  bit                           rows_hold;
  int                           drop_src;

  // Other pseudo-channel: heads, admitted reads and the inputs of the next
  // cycle. Its admissions count toward the shares when other_count is set.
  req_t                         other_q               [NUM_REQS] [$];
  bit                           other_on              [NUM_REQS];
  entry_t                       other_list            [       $];
  bit                           other_count;
  int                           other_grants          [NUM_REQS];
  bit                           other_retire_next;
  int                           other_retire_src_next;
  bit           [ NUM_VBAS-1:0] block_next;

  // Measurements
  longint                       win_cost              [NUM_REQS];
  int                           win_start;
  int                           wait_max              [NUM_REQS];
  int                           last_wait             [NUM_REQS];
  int                           grants                [NUM_REQS];
  int                           aged_grants;
  int                           min_deficit           [NUM_REQS];

  // Waits checked by the service-bound assertion, per deficit cap range
  int                           debt_waits            [       2];
  int                           debt_wait_max         [       2];
  longint                       debt_wait_allow       [       2];
  bit           [ NUM_VBAS-1:0] held_expect;

  // ===========================================================================
  // Helpers
  // ===========================================================================
  function automatic int vba_of(int bank);
    return qos_arb_model::vba_of(bank);
  endfunction

  function automatic int bank_a(int vba);
    return qos_arb_model::bank_a(vba);
  endfunction

  function automatic req_t make_req(bit row, bit write, int bank);
    req_t q;
    q          = '0;
    q.row      = row;
    q.write    = write;
    q.bank     = bank_t'(row ? bank_a(vba_of(bank)) : bank);
    q.row_addr = row_t'((row_addr_span > 0) ? $urandom_range(row_addr_span - 1) : $urandom);
    q.col      = col_t'($urandom);
    q.slot     = wb_slot_t'($urandom);
    q.burst    = burst_t'($urandom);
    return q;
  endfunction

  function automatic void push(int r, bit row, bit write, int bank);
    srcq[r].push_back(make_req(row, write, bank));
  endfunction

  function automatic void fail(string msg);
    $error("[%0d] %s", cycle, msg);
    errors++;
  endfunction

  function automatic void set_default_cfg();
    cfg_next = '0;
    for (int r = 0; r < NUM_REQS; r++) begin
      cfg_next.weight[r]  = 8'd1;
      cfg_next.resv_rd[r] = (r == MAINT_REQ) ? 6'd2 : 6'd8;
      cfg_next.resv_wr[r] = (r == MAINT_REQ) ? 5'd2 : 5'd4;
    end
    cfg_next.quantum     = 8'd64;
    cfg_next.deficit_cap = 16'd1024;
    cfg_next.age_cap     = 12'd1024;
  endfunction

  function automatic void set_weights(int w0, int w1, int w2, int w3, int w4);
    cfg_next.weight[0] = 8'(w0);
    cfg_next.weight[1] = 8'(w1);
    cfg_next.weight[2] = 8'(w2);
    cfg_next.weight[3] = 8'(w3);
    cfg_next.weight[4] = 8'(w4);
  endfunction

  function automatic void clear_window();
    foreach (win_cost[r]) win_cost[r] = 0;
    win_start = cycle;
  endfunction

  // Share of admitted data beats against the weight share, 5% relative
  function automatic void check_shares(int w0, int w1, int w2, int w3, string label);
    int     weights[4];
    longint total;
    int     wsum;
    weights = '{w0, w1, w2, w3};
    total   = 0;
    wsum    = 0;
    for (int r = 0; r < NUM_PORTS; r++) begin
      if (weights[r] != 0) begin
        total += win_cost[r];
        wsum += weights[r];
      end
    end
    for (int r = 0; r < NUM_PORTS; r++) begin
      real share;
      real target;
      if (weights[r] == 0) continue;
      share  = (total == 0) ? 0.0 : real'(win_cost[r]) / real'(total);
      target = real'(weights[r]) / real'(wsum);
      $display("  %s port %0d: %0d beats, share %6.4f, target %6.4f", label, r, win_cost[r], share,
               target);
      if ((share < target * (1.0 - SHARE_TOL)) || (share > target * (1.0 + SHARE_TOL))) begin
        fail($sformatf("%s: port %0d share %6.4f outside 5%% of %6.4f", label, r, share, target));
      end
    end
  endfunction

  // ===========================================================================
  // Back end
  // ===========================================================================
  function automatic void admit_entry(int src, req_t q);
    entry_t e;
    e.src   = src;
    e.row   = q.row;
    e.write = q.write;
    e.bank     = q.bank;
    e.row_addr = int'(q.row_addr);
    e.admit    = cycle;
    e.start    = -1;
    if (q.row) begin
      // Started by the row path stand-in below
      e.ready = -1;
      row_list.push_back(e);
    end else begin
      e.ready = cycle + col_hold_min + int'($urandom_range(col_hold_max - col_hold_min));
      if (q.write) wr_list.push_back(e);
      else rd_list.push_back(e);
    end
  endfunction

  // Row path stand-in: one sequence of ROW_SEQ cycles at a time, chosen as
  // the row generator chooses. A row starts only when no column request to
  // its VBA is queued and no column head waits on the row path for it,
  // except the token holder. A row write starts after the older row writes
  // of its block and a row read after every row write of its block. The
  // token goes to the oldest unstarted row that has waited token_age
  // cycles, unless a column head waits on that row's VBA, and then stays
  // free. Client rows are not chosen while training runs.
  function automatic bit col_work(int vba);
    foreach (rd_list[i]) if (vba_of(rd_list[i].bank) == vba) return 1;
    foreach (wr_list[i]) if (vba_of(wr_list[i].bank) == vba) return 1;
    return 0;
  endfunction

  function automatic bit row_bound(int k);
    foreach (row_list[j]) begin
      if (j != k && vba_of(row_list[j].bank) == vba_of(row_list[k].bank)
          && row_list[j].row_addr == row_list[k].row_addr && row_list[j].write
          && (j < k || !row_list[k].write)) begin
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic int row_key(int i);
    int src;
    src = row_list[i].src;
    return ((round_credit[src] != 0) ? 256 : 0) + int'(cur_in.cfg.weight[src]);
  endfunction

  function automatic void row_step(int n, ref arb_in_t nxt);
    int run;
    int pick;
    bit cand_credit;
    run = -1;
    foreach (row_list[i]) if (row_list[i].start >= 0) run = i;
    if (drop_src >= 0 && run < 0) begin
      foreach (row_list[i]) begin
        if (row_list[i].src == drop_src && !row_list[i].write && row_list[i].start < 0) begin
          nxt.row_retire       = 1;
          nxt.row_retire_write = 0;
          if (token_idx == i) token_idx = -1;
          else if (token_idx > i) token_idx--;
          row_list.delete(i);
          break;
        end
      end
      drop_src = -1;
    end
    if (run >= 0 && row_list[run].ready <= n) begin
      nxt.row_retire       = 1;
      nxt.row_retire_write = row_list[run].write;
      if (token_idx > run) token_idx--;
      row_list.delete(run);
      run = -1;
    end
    if (token_idx < 0) begin
      int oldest;
      oldest = -1;
      foreach (row_list[i]) begin
        if (oldest < 0 && row_list[i].start < 0 && n - row_list[i].admit >= token_age) begin
          oldest = i;
        end
      end
      if (oldest >= 0 && !col_held[0][vba_of(row_list[oldest].bank)]) token_idx = oldest;
    end
    pick        = -1;
    cand_credit = 0;
    if (run < 0 && !rows_hold) begin
      foreach (row_list[i]) begin
        int  vba;
        bit  cand;
        vba  = vba_of(row_list[i].bank);
        cand = row_list[i].start < 0 && row_list[i].admit <= n - 2 && (rows_free || !col_work(vba))
            && !row_bound(i) && !block_next[vba]
            && (!col_held[0][vba] || token_idx == i)
            && !(train_next && row_list[i].src != MAINT_REQ);
        if (cand && round_credit[row_list[i].src] != 0) cand_credit = 1;
        if (cand && (pick < 0 || token_idx == i
                     || (token_idx != pick && row_key(i) > row_key(pick)))) begin
          pick = i;
        end
      end
      if (pick >= 0) begin
        row_list[pick].start = n;
        row_list[pick].ready = n + row_len;
        if (n - row_list[pick].admit > row_start_max) row_start_max = n - row_list[pick].admit;
        if (token_idx == pick) token_idx = -1;
      end
    end

    // Round credit as the row generator keeps it
    for (int r = 0; r < NUM_REQS; r++) begin
      int weight;
      weight = int'(cur_in.cfg.weight[r]);
      if (pick >= 0 && !cand_credit) round_credit[r] += weight;
      if (round_credit[r] > 2 * weight) round_credit[r] = 2 * weight;
      if (pick >= 0 && row_list[pick].src == r && round_credit[r] != 0) round_credit[r]--;
      nxt.row_credit[r] = credit_fixed ? fixed_credit[r] : round_credit[r];
    end
    foreach (nxt.row_rd_wait[p]) nxt.row_rd_wait[p] = 0;
    foreach (row_list[i]) begin
      if (row_list[i].src < NUM_PORTS && !row_list[i].write && row_list[i].start < 0) begin
        nxt.row_rd_wait[row_list[i].src] = 1;
      end
    end

    nxt.owned       = '0;
    nxt.token_valid = token_idx >= 0;
    nxt.token_vba   = (token_idx >= 0) ? vba_of(row_list[token_idx].bank) : 0;
    foreach (nxt.ent_valid[e]) nxt.ent_valid[e] = 0;
    begin
      int rd_next;
      int wr_next;
      rd_next = 0;
      wr_next = ROW_QUEUE_N / 2;
      foreach (row_list[i]) begin
        int e;
        if (row_list[i].start >= 0) nxt.owned[vba_of(row_list[i].bank)] = 1;
        if (row_list[i].write) begin
          e = wr_next;
          wr_next++;
        end else begin
          e = rd_next;
          rd_next++;
        end
        nxt.ent_valid[e] = 1;
        nxt.ent_vba[e]   = vba_of(row_list[i].bank);
        nxt.ent_row[e]   = row_list[i].row_addr;
        nxt.ent_src[e]   = row_list[i].src;
      end
    end
  endfunction

  // Oldest entry ready by cycle n, at most one per list and cycle
  function automatic int pick_retire(ref entry_t list[$], input int n);
    int best;
    best = -1;
    foreach (list[i]) begin
      if (list[i].ready <= n && (best < 0 || list[i].ready < list[best].ready)) begin
        best = i;
      end
    end
    return best;
  endfunction

  // ===========================================================================
  // Independent checks of every admission
  // ===========================================================================
  function automatic void check_admission(int g, req_t q);
    int vba;
    int rd_in;
    int wr_in;
    int row_rd_in;
    int row_wr_in;
    vba = vba_of(q.bank);

    // A write, WR_row included, goes past no queued row read of its own
    // port's block
    if (q.write) begin
      foreach (row_list[i]) begin
        if (!row_list[i].write && row_list[i].src == g && vba_of(row_list[i].bank) == vba
            && row_list[i].row_addr == int'(q.row_addr)) begin
          fail($sformatf("%s write of port %0d admitted past its own queued row read",
                         q.row ? "row" : "column", g));
        end
      end
    end

    // A column request goes to no VBA owned by the row path or holding the
    // token, and past no queued row of its block that admission order binds
    if (!q.row) begin
      if (cur_in.owned[vba]) fail($sformatf("column admitted to VBA %0d owned by a row", vba));
      if (cur_in.token_valid && cur_in.token_vba == vba && !cur_in.train) begin
        fail($sformatf("column admitted to VBA %0d of the token", vba));
      end
      foreach (row_list[i]) begin
        if (vba_of(row_list[i].bank) == vba && row_list[i].row_addr == int'(q.row_addr)
            && (row_list[i].write || (q.write && row_list[i].src == g))) begin
          fail($sformatf("column %s of port %0d admitted past a queued row of its block",
                         q.write ? "write" : "read", g));
        end
      end
    end

    // Queue totals after this admission
    rd_in     = rd_list.size() + ((!q.row && !q.write) ? 1 : 0);
    wr_in     = wr_list.size() + ((!q.row && q.write) ? 1 : 0);
    row_rd_in = 0;
    row_wr_in = 0;
    foreach (row_list[i]) begin
      if (row_list[i].write) row_wr_in++;
      else row_rd_in++;
    end
    if (q.row && q.write) row_wr_in++;
    if (q.row && !q.write) row_rd_in++;
    if (rd_in > RD_ENTRIES) fail("read queue overfilled");
    if (wr_in > WR_ENTRIES) fail("write queue overfilled");
    if (row_rd_in > ROW_QUEUE || row_wr_in > ROW_QUEUE) fail("row queue overfilled");

    // Nothing goes to a VBA closed by refresh
    if (cur_in.vba_block[vba]) fail($sformatf("admitted to VBA %0d while it is blocked", vba));

    // Training admits only the maintenance requester
    if (cur_in.train && g != MAINT_REQ) fail("client admitted during training");
    if (!cur_in.admit_en) fail("admission while disabled");
  endfunction

  // Entries held beyond reservations never cut into the unused reservations,
  // except by the amount that the reservations exceed the queue and one
  // entry for each requester without a reservation that holds entries
  function automatic void check_reservations();
    int used[NUM_REQS];
    int over;
    int resv_sum;
    int excess;
    int no_resv;
    foreach (used[r]) used[r] = 0;
    foreach (rd_list[i]) used[rd_list[i].src]++;
    over     = 0;
    resv_sum = 0;
    no_resv  = 0;
    for (int r = 0; r < NUM_REQS; r++) begin
      resv_sum += int'(cfg.resv_rd[r]);
      if (used[r] > int'(cfg.resv_rd[r])) over += used[r] - int'(cfg.resv_rd[r]);
      if (cfg.resv_rd[r] == '0 && used[r] != 0) no_resv++;
    end
    excess = (resv_sum > RD_ENTRIES) ? resv_sum - RD_ENTRIES : 0;
    if (resv_sum - RD_ENTRIES + over > excess + no_resv) begin
      fail($sformatf("%0d reads held over reservations of %0d in all", over, resv_sum));
    end
  endfunction

  // ===========================================================================
  // Stimulus per test
  // ===========================================================================
  // Traffic kinds of a saturated source
  typedef enum int {
    SRC_IDLE,
    SRC_COL_RD,
    SRC_COL_MIX,
    SRC_ROW_RD,
    SRC_ANY,
    SRC_COL_RD_LOOP,
    SRC_ROW_RD_GAP
  } src_kind_e;

  src_kind_e src_kind   [NUM_REQS];
  int        src_vba    [NUM_REQS];

  // A gapped row source shows its next row head row_gap cycles after a grant
  int        row_gap;
  int        gap_until  [NUM_REQS];

  // Closed-loop sources: a read is issued again loop_delay cycles after it
  // retires, with at most loop_limit reads outstanding per source
  int        loop_limit;
  int        loop_delay;
  int        loop_out   [NUM_REQS];
  int        loop_back  [NUM_REQS] [$];

  // Bank choice of a source without a fixed VBA
  localparam int SRC_ANY_BANK = -1;
  localparam int SRC_LOW_HALF = -2;
  localparam int SRC_HIGH_HALF = -3;

  function automatic void top_up();
    for (int r = 0; r < NUM_REQS; r++) begin
      while (other_on[r] && other_q[r].size() < 3) begin
        other_q[r].push_back(make_req(0, 0, int'($urandom_range(NUM_BANKS - 1))));
      end
    end
    for (int r = 0; r < NUM_REQS; r++) begin
      while (loop_back[r].size() != 0 && loop_back[r][0] <= cycle) begin
        void'(loop_back[r].pop_front());
        loop_out[r]--;
      end
      if (src_kind[r] == SRC_COL_RD_LOOP) begin
        while (loop_out[r] < loop_limit) begin
          push(r, 0, 0, int'($urandom_range(NUM_BANKS - 1)));
          loop_out[r]++;
        end
        continue;
      end
      if (src_kind[r] == SRC_ROW_RD_GAP) begin
        if (srcq[r].size() == 0 && cycle >= gap_until[r]) push(r, 1, 0, int'($urandom_range(NUM_BANKS - 1)));
        continue;
      end
      while (srcq[r].size() < 3 && src_kind[r] != SRC_IDLE) begin
        int bank;
        if (src_vba[r] >= 0) bank = bank_a(src_vba[r]) + 4 * int'($urandom_range(1));
        else if (src_vba[r] == SRC_LOW_HALF) bank = int'($urandom_range(7));
        else if (src_vba[r] == SRC_HIGH_HALF) bank = int'($urandom_range(15, 8));
        else bank = int'($urandom_range(NUM_BANKS - 1));
        unique case (src_kind[r])
          SRC_COL_RD:  push(r, 0, 0, bank);
          SRC_COL_MIX: push(r, 0, $urandom_range(1), bank);
          SRC_ROW_RD:  push(r, 1, 0, bank);
          default:     push(r, $urandom_range(3) == 0, $urandom_range(1), bank);
        endcase
      end
    end
  endfunction

  // ===========================================================================
  // Service-bound coverage
  // ===========================================================================
  // Waits on pseudo-channel 0 that start in debt while the assertion's
  // conditions hold, split by a deficit cap below or from the row cost
  always @(negedge clk) begin
    if (running && rst_n) begin
      int range;
      range = (int'(u_dut.cfg_r.deficit_cap) >= ROW_SEQ) ? 1 : 0;
      for (int r = 0; r < NUM_REQS; r++) begin
        if (u_dut.waiting[0][r] && (u_dut.wait_r[0][r] == '0) && (u_dut.debt_now[r] != '0)) begin
          debt_waits[range]++;
        end
        if (u_dut.waiting[0][r] && (u_dut.debt_left_r[0][r] == '0)
            && (int'(u_dut.wait_r[0][r]) > debt_wait_max[range])) begin
          debt_wait_max[range]   = int'(u_dut.wait_r[0][r]);
          debt_wait_allow[range] = longint'(u_dut.allow_r[0][r]);
        end
      end
    end
  end

  // ===========================================================================
  // Cycle loop
  // ===========================================================================
  always @(posedge clk) begin
    if (!running) begin
      drive(cur_in);
    end else begin
      int      g;
      int      g_other;
      int      expected;
      int      n;
      arb_in_t nxt;

      // Grant of the cycle that ends here, with the other pseudo-channel's
      // heads and grant as the shared deficits see them
      g = -1;
      for (int r = 0; r < NUM_REQS; r++) if (req_grant[r]) g = r;
      g_other = -1;
      for (int r = 0; r < NUM_REQS; r++) if (other_grant[r]) g_other = r;
      cur_in.other_want = u_dut.want[1];
      cur_in.other_able = u_dut.able[1];
      cur_in.other_grant = g_other;
      cur_in.other_row = (g_other >= 0) && u_dut.head_row[1][g_other];
      expected = model.evaluate(cur_in);
      if (expected != g) begin
        fail($sformatf(
             "grant %0d, model expects %0d (turn %0d refill %0d)",
             g,
             expected,
             model.turn,
             model.refill
             ));
      end

      // The admission output is registered, so it shows last cycle's grant
      if (adm_valid != (last_grant >= 0)) fail("o_adm_valid disagrees with last cycle's grant");
      if (last_grant >= 0) begin
        if (adm.src != req_id_t'(last_grant)) fail("o_adm.src disagrees with last cycle's grant");
        if (adm.req != last_grant_req) fail("o_adm.req is not last cycle's granted head");
      end
      last_grant = g;
      if (g >= 0) last_grant_req = cur_in.req[g];

      if (g >= 0) begin
        check_admission(g, cur_in.req[g]);
        if (model.aged[g]) aged_grants++;
      end
      for (int r = 0; r < NUM_REQS; r++) begin
        if (cur_in.valid[r] && model.blocked[r]) blocked_seen++;
        if (cur_in.valid[r] && model.head_class[r] == HEAD_TOKEN) token_holds++;
        if (cur_in.valid[r] && model.head_class[r] == HEAD_BLOCK) begin
          block_holds++;
          if (cur_in.req[r].row) row_block_holds++;
        end
        if (cur_in.valid[r] && model.head_class[r] == HEAD_OWNED) owned_holds++;
        if (cur_in.valid[r] && model.head_class[r] == HEAD_KEEP) keep_holds++;
      end
      for (int r = 0; r < NUM_REQS; r++) begin
        if (u_dut.want[0][r] != model.refill_want[r] || u_dut.able[0][r] != model.refill_able[r]) begin
          fail($sformatf("port %0d want %0b able %0b, model expects %0b %0b", r,
                         u_dut.want[0][r], u_dut.able[0][r], model.refill_want[r],
                         model.refill_able[r]));
        end
      end
      if (col_held[0] != held_expect) begin
        fail($sformatf("o_col_held %b, model expects %b", col_held[0], held_expect));
      end
      held_expect = model.held_vba;
      if (g >= 0 && !model.weighted[g]) begin
        bit weighted_eligible;
        weighted_eligible = 0;
        for (int r = 0; r < NUM_REQS; r++) if (model.owing[r]) weighted_eligible = 1;
        if (model.aged[g]) bg_aged_grants++;
        else if (weighted_eligible) fail($sformatf("background %0d admitted past an eligible weighted head", g));
        else if (cur_in.valid[0] || cur_in.valid[1] || cur_in.valid[2]) bg_space_grants++;
      end
      if (g >= 0 && model.weighted[g] && !model.aged[g] && model.deficit[g] < model.cost_of(
              cur_in.req[g]
          )) begin
        owing_grants++;
      end
      model.update(cur_in, g);
      for (int r = 0; r < NUM_REQS; r++) begin
        if (model.deficit[r] < min_deficit[r]) min_deficit[r] = model.deficit[r];
      end

      // Apply the grant
      if (g >= 0) begin
        req_t q;
        q = srcq[g].pop_front();
        admit_entry(g, q);
        win_cost[g] += q.row ? ROW_SEQ : 1;
        grants[g]++;
        gap_until[g] = cycle + 1 + row_gap;
        last_wait[g] = cycle - head_since[g];
        if (last_wait[g] > wait_max[g]) wait_max[g] = last_wait[g];
        head_since[g] = cycle + 1;
      end
      if (g_other >= 0) begin
        entry_t e;
        req_t   q;
        q       = other_q[g_other].pop_front();
        e.src   = g_other;
        e.row   = 0;
        e.write = 0;
        e.bank  = q.bank;
        e.admit = cycle;
        e.ready = cycle + col_hold_min + int'($urandom_range(col_hold_max - col_hold_min));
        other_list.push_back(e);
        if (other_list.size() > RD_ENTRIES) fail("other read queue overfilled");
        if (other_count) win_cost[g_other] += 1;
        other_grants[g_other]++;
      end
      if (test_name != "random") check_reservations();
      cycle++;
      n = cycle;

      // Test stimulus may change sources and configuration here
      stimulus();
      top_up();

      // Retires of cycle n
      nxt.rd_retire        = 0;
      nxt.rd_retire_src    = 0;
      nxt.wr_retire        = 0;
      nxt.wr_retire_src    = 0;
      nxt.row_retire       = 0;
      nxt.row_retire_write = 0;
      if ($urandom_range(99) < retire_pct) begin
        int i;
        i = pick_retire(rd_list, n);
        if (i >= 0) begin
          nxt.rd_retire     = 1;
          nxt.rd_retire_src = rd_list[i].src;
          if (src_kind[rd_list[i].src] == SRC_COL_RD_LOOP) begin
            loop_back[rd_list[i].src].push_back(n + loop_delay);
          end
          rd_list.delete(i);
        end
        i = pick_retire(wr_list, n);
        if (i >= 0) begin
          nxt.wr_retire     = 1;
          nxt.wr_retire_src = wr_list[i].src;
          wr_list.delete(i);
        end
      end
      row_step(n, nxt);

      // Other pseudo-channel's retire and pending work
      other_retire_next     = 0;
      other_retire_src_next = 0;
      if ($urandom_range(99) < retire_pct) begin
        int i;
        i = pick_retire(other_list, n);
        if (i >= 0) begin
          other_retire_next     = 1;
          other_retire_src_next = other_list[i].src;
          other_list.delete(i);
        end
      end

      // Heads
      for (int r = 0; r < NUM_REQS; r++) begin
        nxt.valid[r] = srcq[r].size() != 0;
        nxt.req[r]   = nxt.valid[r] ? srcq[r][0] : '0;
        if (!cur_in.valid[r] && nxt.valid[r] && !(g == r)) head_since[r] = n;
        if (!nxt.valid[r]) head_since[r] = n + 1;
      end
      nxt.cfg       = cfg_next;
      nxt.admit_en  = admit_next;
      nxt.train     = train_next;
      nxt.vba_block = block_next;

      cur_in        = nxt;
      drive(nxt);

      if (cycle > WATCHDOG) begin
        $fatal(1, "cycle watchdog expired");
      end
    end
  end

  task automatic drive(arb_in_t x);
    cfg              <= x.cfg;
    admit_en         <= x.admit_en;
    train_active     <= x.train;
    rd_retire_valid  <= x.rd_retire;
    rd_retire_src    <= req_id_t'(x.rd_retire_src);
    wr_retire_valid  <= x.wr_retire;
    wr_retire_src    <= req_id_t'(x.wr_retire_src);
    row_retire_valid <= x.row_retire;
    row_retire_write <= x.row_retire_write;
    vba_block        <= x.vba_block;
    token_valid      <= x.token_valid;
    token_vba        <= vba_t'(x.token_vba);
    for (int r = 0; r < NUM_REQS; r++) row_credit[r] <= row_credit_t'(x.row_credit[r]);
    for (int p = 0; p < NUM_PORTS; p++) row_rd_wait[p] <= x.row_rd_wait[p];
    for (int v = 0; v < NUM_VBAS; v++) begin
      vba_state[v] <= x.owned[v] ? VBA_READING : VBA_IDLE;
    end
    for (int e = 0; e < ROW_QUEUE_N; e++) begin
      row_entry[e].valid <= x.ent_valid[e];
      row_entry[e].vba   <= vba_t'(x.ent_vba[e]);
      row_entry[e].row   <= row_t'(x.ent_row[e]);
      row_entry[e].src   <= req_id_t'(x.ent_src[e]);
    end
    for (int r = 0; r < NUM_REQS; r++) begin
      req_valid[r]   <= x.valid[r];
      req[r]         <= x.req[r];
      other_valid[r] <= other_q[r].size() != 0;
      other_req[r]   <= (other_q[r].size() != 0) ? other_q[r][0] : '0;
    end
    other_retire_valid <= other_retire_next;
    other_retire_src   <= req_id_t'(other_retire_src_next);
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================
  // Phase state shared by the stimulus of each test
  int phase;
  int mark;
  int keep_mark;
  int keep_runs;
  int limit_hits;
  int limit_admits;
  int limit_wait_max;
  int limit_since       [NUM_REQS];
  int limit_kept_prev   [NUM_REQS];
  int free_runs;
  int probe_count;
  int probe_wait_max;
  int probe_src;
  int probe_since;
  bit probe_live;
  int port0_peak;

  // Cycles in a row in which o_col_held marks a VBA that the row path does
  // not own
  int held_free_run[NUM_VBAS];
  int held_free_max;
  int grants_mark[NUM_REQS];

  // Admissions below zero deficit, and the grant and owing heads of the
  // cycle that just ended
  int owing_grants;

  // Background admissions by age, and those made while the weighted heads
  // of ports 0 to 2 were all held or short of space
  int bg_aged_grants;
  int bg_space_grants;
  int blocked_seen;

  // Column probe of one requester, measured from head to admission
  function automatic void probe_check(int bound, string label);
    if (probe_live && grants[probe_src] != mark) begin
      probe_live = 0;
      port0_peak = 0;
      probe_count++;
      if (last_wait[probe_src] > probe_wait_max) probe_wait_max = last_wait[probe_src];
      if (last_wait[probe_src] > bound) begin
        fail($sformatf("%s: probe waited %0d cycles, bound %0d", label, last_wait[probe_src], bound
             ));
      end
    end
  endfunction

  function automatic void probe_start(int r, bit row, int bank);
    probe_src  = r;
    probe_live = 1;
    mark       = grants[r];
    push(r, row, 0, bank);
  endfunction

  function automatic void stimulus();
    qos_cfg_t c;
    c = cfg_next;

    unique case (test_name)
      // Four saturated column ports at 8/4/2/2 with the back end full
      "shares", "age_charge": begin
        if (cycle == 5000) clear_window();
        if (cycle > 5000 && cycle - win_start == WINDOW) begin
          check_shares(8, 4, 2, 2, $sformatf("window %0d", phase));
          phase++;
          clear_window();
        end
        if (phase == 3) begin
          if (test_name == "age_charge") begin
            bit negative;
            negative = 0;
            for (int r = 0; r < NUM_PORTS; r++) if (min_deficit[r] < 0) negative = 1;
            $display("  aged admissions %0d, lowest deficits %0d %0d %0d %0d", aged_grants,
                     min_deficit[0], min_deficit[1], min_deficit[2], min_deficit[3]);
            if (aged_grants < 100) fail("age cap did not fire");
            if (!negative) fail("aged admissions were not charged below zero");
          end
          finish_test();
        end
      end

      // Closed-loop column ports at 8/4/2/2, each emptying its queue between
      // returns
      "shares_loop": begin
        if (cycle == 5000) clear_window();
        if (cycle > 5000 && cycle - win_start == WINDOW) begin
          check_shares(8, 4, 2, 2, $sformatf("window %0d", phase));
          phase++;
          clear_window();
        end
        if (phase == 2) finish_test();
      end

      // Row streams at 8/4/2/2 where port 0 shows its next row head a few
      // cycles after each admission, as a port does whose rows alternate
      // between the pseudo-channels under one ID
      "row_gap_shares": begin
        if (cycle == 5000) clear_window();
        if (cycle > 5000 && cycle - win_start == WINDOW) begin
          check_shares(8, 4, 2, 2, $sformatf("window %0d", phase));
          phase++;
          clear_window();
        end
        if (phase == 2) finish_test();
      end

      // Row stream on port 0 beside column ports
      "shares_mixed": begin
        if (cycle == 5000) clear_window();
        if (cycle > 5000 && cycle - win_start == WINDOW) begin
          check_shares(8, 4, 2, 2, $sformatf("window %0d", phase));
          phase++;
          clear_window();
        end
        if (phase == 2) finish_test();
      end

      // Port 3 is background. It is served by the age cap, and from its
      // reserved entries while the weighted heads wait for space, and never
      // past an eligible weighted head (checked at every admission).
      "background": begin
        if (cycle == 5000) begin
          clear_window();
          mark            = grants[3];
          bg_aged_grants  = 0;
          bg_space_grants = 0;
        end
        if (cycle == 5000 + WINDOW) begin
          int bg;
          bg = grants[3] - mark;
          $display("  background grants in window: %0d, %0d by age (age cap %0d), %0d with the weighted heads short of space",
                   bg, bg_aged_grants, cfg.age_cap, bg_space_grants);
          if (bg_aged_grants > WINDOW / (int'(cfg.age_cap) + 1) + 2)
            fail("background port aged beyond the age cap");
          if (bg != bg_aged_grants + bg_space_grants) fail("background grants miscounted");
          check_shares(8, 4, 2, 0, "weighted ports");
          for (int r = 0; r < 3; r++) src_kind[r] = SRC_IDLE;
          mark = grants[3];
        end
        if (cycle == 5000 + WINDOW + 5000) begin
          $display("  background grants with weighted ports idle: %0d", grants[3] - mark);
          if (grants[3] - mark < 2000) fail("background port not served while others idle");
          finish_test();
        end
      end

      // Sparse reads of port 1 beside a saturating port 0. Port 0 may fill
      // the read queue only up to the others' reservations (64 - 3 x 8 - 2).
      "reserve": begin
        int held;
        held = 0;
        foreach (rd_list[i]) if (rd_list[i].src == 0) held++;
        if (held > port0_peak) port0_peak = held;
        probe_check(int'(cfg.age_cap) + 4, "reserved read");
        if (!probe_live && srcq[1].size() == 0 && cycle % 200 == 0 && cycle > 2000) begin
          probe_start(1, 0, $urandom_range(15));
        end
        if (cycle == 60_000) begin
          $display("  reserved reads: %0d, longest wait %0d, port 0 peak reads %0d", probe_count,
                   probe_wait_max, port0_peak);
          if (probe_count < 50) fail("too few reserved reads measured");
          if (port0_peak != RD_ENTRIES - 3 * 8 - 2)
            fail("port 0 did not fill its share of the queue");
          finish_test();
        end
      end

      // Weights rewritten while every port has requests queued
      "reweight": begin
        if (cycle == 5000) clear_window();
        if (cycle == 5000 + WINDOW) begin
          check_shares(8, 4, 2, 2, "before rewrite");
          c.weight[0]   = 8'd2;
          c.weight[1]   = 8'd2;
          c.weight[2]   = 8'd4;
          c.weight[3]   = 8'd8;
          c.deficit_cap = 16'd600;
        end
        if (cycle == 10_000 + WINDOW) clear_window();
        if (cycle == 10_000 + 2 * WINDOW) begin
          check_shares(2, 2, 4, 8, "after rewrite");
          c.deficit_cap = 16'd200;
        end

        // A cap below weight x quantum limits each round to the cap
        if (cycle == 15_000 + 2 * WINDOW) clear_window();
        if (cycle == 15_000 + 3 * WINDOW) begin
          check_shares(128, 128, 200, 200, "capped at 200");
          finish_test();
        end
      end

      // Column reads of port 1 and maintenance against a row stream on VBA 3.
      // A read waits for the sequence running on its VBA and at most one
      // chosen behind it, because a held head stops further choices there.
      "excl_col_head": begin
        probe_check(2 * ROW_SEQ + 8, "column head behind rows");
        if (!probe_live && cycle > 1000 && cycle % 700 == 0) begin
          probe_start((probe_count % 2 == 0) ? 1 : MAINT_REQ, 0, bank_a(3) + 4 * (probe_count % 2));
        end
        if (cycle == 80_000) begin
          $display("  column probes: %0d, longest wait %0d (bound %0d), rows admitted %0d, owned holds %0d",
                   probe_count, probe_wait_max, 2 * ROW_SEQ + 8, grants[0], owned_holds);
          if (probe_count < 50) fail("too few column probes measured");
          if (grants[0] < 500) fail("row stream did not continue");
          finish_test();
        end
      end

      // A row read of port 0 against column streams on both banks of VBA 5.
      // The row holds no bank, so it is admitted at once, and it starts once
      // it holds the token and the column requests already queued drain.
      "excl_row_head": begin
        probe_check(16, "row head beside columns");
        if (!probe_live && cycle > 1000 && cycle % 1000 == 0) begin
          probe_start(0, 1, bank_a(5));
        end
        if (cycle == 80_000) begin
          $display("  row probes: %0d, longest admission wait %0d (bound 16), longest start %0d (bound %0d), token holds %0d",
                   probe_count, probe_wait_max, row_start_max, token_age + 2 * col_hold_max,
                   token_holds);
          if (probe_count < 60) fail("too few row probes measured");
          if (row_start_max > token_age + 2 * col_hold_max) fail("row start past its bound");
          if (token_holds == 0) fail("no column head held by the token");
          finish_test();
        end
      end

      // A client row read to VBA 7 is queued when training starts. Queued
      // rows hold nothing, so maintenance reads to VBA 7 are admitted in
      // their first cycle while client heads are stopped.
      "train_stop": begin
        if (cycle == 2000) begin
          probe_start(0, 1, bank_a(7));
        end
        if (cycle == 2100) begin
          train_next  = 1;
          src_kind[1] = SRC_IDLE;
          mark        = grants[MAINT_REQ];
          push(MAINT_REQ, 0, 0, bank_a(7));
        end
        if (cycle >= 2102 && cycle < 2400 && cycle % 20 == 2) begin
          if (srcq[MAINT_REQ].size() != 0) fail("maintenance read held in training");
          push(MAINT_REQ, 0, 0, bank_a(7) + 4 * (cycle % 40 == 2 ? 1 : 0));
        end
        if (cycle == 2400) begin
          $display("  maintenance reads admitted in training: %0d, longest wait %0d",
                   grants[MAINT_REQ] - mark, wait_max[MAINT_REQ]);
          if (grants[MAINT_REQ] - mark < 16) fail("maintenance reads not admitted in training");
          if (wait_max[MAINT_REQ] != 0) fail("maintenance read not admitted in its first cycle");
          train_next = 0;
        end
        if (cycle == 6000) begin
          if (srcq[0].size() != 0) fail("row head never admitted");
          finish_test();
        end
      end

      // Rows and columns of every kind over two rows per VBA, so column heads
      // meet queued rows of their block; every admission is checked against
      // the block order
      "block_order": begin
        if (cycle == 60_000) begin
          $display("  grants: %0d %0d %0d %0d %0d, block holds %0d, owned holds %0d, token holds %0d",
                   grants[0], grants[1], grants[2], grants[3], grants[4], block_holds,
                   owned_holds, token_holds);
          $display("  row writes held behind their own port's row read: %0d cycles",
                   row_block_holds);
          if (block_holds < 100) fail("too few heads held by block order");
          if (row_block_holds == 0) fail("no row write held behind its own port's row read");
          for (int r = 0; r < NUM_PORTS; r++) begin
            if (grants[r] < 500) fail($sformatf("port %0d starved", r));
          end
          finish_test();
        end
      end

      // Both pseudo-channels saturated at 8/4/2/2, shares over the channel
      "channel_shares": begin
        if (cycle == 5000) clear_window();
        if (cycle > 5000 && cycle - win_start == WINDOW) begin
          check_shares(8, 4, 2, 2, $sformatf("window %0d", phase));
          phase++;
          clear_window();
        end
        if (phase == 2) finish_test();
      end

      // Port 0 moves between the pseudo-channels every few hundred cycles,
      // so it runs dry on one while it is busy on the other
      "channel_uneven": begin
        if (cycle % 300 == 0) begin
          bit here;
          here        = (cycle / 300) % 2 == 0;
          src_kind[0] = here ? SRC_COL_RD : SRC_IDLE;
          other_on[0] = !here;
        end
        if (cycle == 5000) clear_window();
        if (cycle > 5000 && cycle - win_start == WINDOW) begin
          check_shares(8, 4, 2, 2, $sformatf("window %0d", phase));
          phase++;
          clear_window();
        end
        if (phase == 2) finish_test();
      end

      // Port 0 only on the other pseudo-channel. This one keeps admitting
      // ports 1 to 3 when their deficits are spent while port 0 still holds
      // deficit, charging them below zero.
      "work_conserve": begin
        if (cycle == 5000) clear_window();
        if (cycle > 5000 && cycle - win_start == WINDOW) begin
          check_shares(8, 4, 2, 2, $sformatf("window %0d", phase));
          $display("  owing admissions %0d, lowest deficits %0d %0d %0d %0d", owing_grants,
                   min_deficit[0], min_deficit[1], min_deficit[2], min_deficit[3]);
          if (owing_grants < 100) fail("no admission below zero deficit was seen");
          phase++;
          clear_window();
        end
        if (phase == 2) finish_test();
      end

      // VBAs closed by refresh at random under saturated column and row
      // traffic
      "vba_block": begin
        if (cycle % 50 == 0) begin
          for (int v = 0; v < NUM_VBAS; v++) block_next[v] = ($urandom_range(3) == 0);
        end
        if (cycle == 60_000) begin
          $display("  grants: %0d %0d %0d %0d, blocked heads seen %0d", grants[0], grants[1],
                   grants[2], grants[3], blocked_seen);
          if (blocked_seen < 1000) fail("too few blocked heads");
          // Port 0's rows take ROW_SEQ cycles each in the back end
          if (grants[0] < 60_000 / ROW_SEQ / 2) fail("row port starved under blocks");
          for (int r = 1; r < NUM_PORTS; r++) begin
            if (grants[r] < 1000) fail($sformatf("port %0d starved under blocks", r));
          end
          finish_test();
        end
      end

      // Ports 1 and 3 go into debt on row admissions with the age cap off,
      // first at a deficit cap below the row cost and then at the reset cap,
      // so the service-bound assertion checks waits that start in debt. A
      // row head is never covered below the row cost, so it is admitted only
      // when no covered head is ready on its pseudo-channel. Ports 0 and 2
      // therefore keep to pseudo-channel 1 in the first part, and the row
      // path stand-in starts rows at once and runs them short, so that row
      // heads keep queue space.
      "service_debt": begin
        if (cycle == 40_000) begin
          src_kind[0] = SRC_COL_RD;
          src_kind[2] = SRC_COL_MIX;
          rows_free   = 0;
          row_len     = ROW_SEQ;
          c.quantum     = 8'd64;
          c.deficit_cap = 16'd1024;
        end
        if (cycle == 80_000) begin
          $display("  grants: %0d %0d %0d %0d %0d", grants[0], grants[1], grants[2], grants[3],
                   grants[4]);
          for (int i = 0; i < 2; i++) begin
            $display("  cap %s 64: waits from debt %0d, longest %0d cycles (bound %0d)",
                     (i == 0) ? "below" : "from", debt_waits[i], debt_wait_max[i],
                     debt_wait_allow[i]);
          end
          if (debt_waits[0] < DEBT_WAITS_MIN || debt_waits[1] < DEBT_WAITS_MIN) begin
            fail("too few waits from debt reached the service-bound assertion");
          end
          finish_test();
        end
      end

      // Column reads of the two background requesters (port 3 and the
      // maintenance requester, weight 0) to VBA 0, where the weighted ports
      // keep the row read queue full of rows. Once the ownership ends no
      // weighted head is eligible, because every one waits for a row entry,
      // so the background head must go in, and o_col_held must clear
      // rather than hold the rows that those heads wait for.
      "background_rows": begin
        probe_check(2 * ROW_SEQ + 16, "background head behind rows");
        for (int v = 0; v < NUM_VBAS; v++) begin
          held_free_run[v] = (col_held[0][v] && !cur_in.owned[v]) ? held_free_run[v] + 1 : 0;
          if (held_free_run[v] > held_free_max) held_free_max = held_free_run[v];
          if (held_free_run[v] == 17) begin
            fail($sformatf("o_col_held holds VBA %0d for 17 cycles without ownership", v));
          end
        end
        if (!probe_live && cycle > 1000 && cycle % 300 == 0) begin
          probe_start((probe_count % 2 == 0) ? 3 : MAINT_REQ, 0, bank_a(0) + 4 * (probe_count % 2));
        end
        if (cycle == 40_000) begin
          $display("  background probes: %0d, longest wait %0d (bound %0d), rows admitted %0d %0d %0d, owned holds %0d, longest held without ownership %0d",
                   probe_count, probe_wait_max, 2 * ROW_SEQ + 16, grants[0], grants[1], grants[2],
                   owned_holds, held_free_max);
          if (probe_count < 40) fail("too few background probes measured");
          if (owned_holds < 1000) fail("background heads were not held by ownership");
          for (int r = 0; r < 3; r++) begin
            if (grants[r] < 20) fail($sformatf("row port %0d starved", r));
          end
          finish_test();
        end
      end

      // The other requesters reserve the whole read queue (18 + 13 + 14 + 19)
      // and port 0 reserves nothing. Port 0's lone reads and writes into the
      // idle queues go in at once, and its stream keeps going, alone and
      // beside the others.
      "reserve_lone": begin
        probe_check(2, "lone request");
        if (phase == 0 && !probe_live && cycle > 1000 && cycle % 500 == 0) begin
          probe_src  = 0;
          probe_live = 1;
          mark       = grants[0];
          push(0, 0, probe_count % 2, $urandom_range(15));
        end
        if (cycle == 20_000) begin
          $display("  lone requests: %0d, longest wait %0d", probe_count, probe_wait_max);
          if (probe_count < 30) fail("too few lone requests measured");
          phase       = 1;
          mark        = grants[0];
          src_kind[0] = SRC_COL_MIX;
        end
        if (cycle == 30_000) begin
          $display("  port 0 alone: %0d admissions", grants[0] - mark);
          if (grants[0] - mark < 100) fail("port 0 stream stalled alone");
          mark = grants[0];
          for (int r = 1; r < NUM_REQS; r++) src_kind[r] = SRC_COL_MIX;
        end
        if (cycle == 50_000) begin
          $display("  port 0 beside the others: %0d admissions, others %0d %0d %0d %0d",
                   grants[0] - mark, grants[1], grants[2], grants[3], grants[4]);
          if (grants[0] - mark < 100) fail("port 0 stream stalled beside the others");
          finish_test();
        end
      end

      // Ports reserve 16 read and 4 write entries each and the maintenance
      // requester none. Ports fill the queues, then training stops them and
      // the maintenance requester must be admitted as their entries drain.
      "reserve_even": begin
        if (cycle == 3000) begin
          train_next = 1;
          for (int r = 0; r < NUM_PORTS; r++) src_kind[r] = SRC_IDLE;
          src_kind[MAINT_REQ] = SRC_COL_MIX;
          mark                = grants[MAINT_REQ];
        end
        if (cycle == 23_000) begin
          $display("  maintenance admissions in training: %0d, longest wait %0d",
                   grants[MAINT_REQ] - mark, wait_max[MAINT_REQ]);
          if (grants[MAINT_REQ] - mark < 100) fail("maintenance requester locked out");
          train_next = 0;
          for (int r = 0; r < NUM_PORTS; r++) src_kind[r] = SRC_COL_MIX;
          for (int r = 0; r < NUM_REQS; r++) grants_mark[r] = grants[r];
        end
        if (cycle == 33_000) begin
          $display("  admissions after training: %0d %0d %0d %0d %0d", grants[0] - grants_mark[0],
                   grants[1] - grants_mark[1], grants[2] - grants_mark[2], grants[3] - grants_mark[3],
                   grants[4] - grants_mark[4]);
          for (int r = 0; r < NUM_REQS; r++) begin
            if (grants[r] - grants_mark[r] < 100) fail($sformatf("requester %0d stalled", r));
          end
          finish_test();
        end
      end

      // Rows are held in the queue while lighter ports fill it. Port 1 ranks
      // ahead of ports 2 and 3 in the row round, and once its row read head
      // waits, the next free entry is kept for it. Once its row is queued,
      // the next free entry goes to port 2 or 3 at once. While no port
      // ahead has a row read head, ports 2 and 3 fill every entry.
      "row_keep": begin
        int queued;
        int row_grant;
        queued = 0;
        foreach (row_list[i]) if (!row_list[i].write) queued++;
        row_grant = (last_grant >= 0 && last_grant_req.row && !last_grant_req.write)
                  ? last_grant : -1;
        unique case (phase)
          0: begin
            if (queued == ROW_QUEUE && cycle > mark + 8) begin
              if (keep_holds != keep_mark) begin
                fail("row read held while no port ahead had a row read head");
              end
              push(1, 1, 0, int'($urandom_range(NUM_BANKS - 1)));
              mark  = cycle;
              phase = 1;
            end
          end
          1: begin
            if (cycle == mark + 6) begin
              drop_src  = (grants[2] % 2 == 0) ? 2 : 3;
              keep_mark = keep_holds;
              mark      = cycle;
              phase     = 2;
            end
          end
          2: begin
            if (row_grant >= 0) begin
              if (row_grant != 1) begin
                fail($sformatf("port %0d took the row entry kept for port 1", row_grant));
              end
              if (keep_holds == keep_mark) fail("no row read head was held for port 1");
              keep_runs++;
              mark  = cycle;
              phase = 3;
            end else if (cycle > mark + 20) begin
              fail("no row read admitted into the freed entry");
              keep_runs++;
              mark  = cycle;
              phase = 3;
            end
          end
          3: begin
            if (cycle == mark + 6) begin
              drop_src  = (grants[2] % 2 == 0) ? 2 : 3;
              keep_mark = keep_holds;
              mark      = cycle;
              phase     = 4;
            end
          end
          4: begin
            if (row_grant >= 0 || cycle > mark + 8) begin
              if (row_grant < 0) fail("row read held although port 1 has its row queued");
              if (keep_holds != keep_mark) fail("row read held after port 1 queued its row");
              free_runs++;
              for (int r = 2; r < NUM_PORTS; r++) begin
                src_kind[r] = SRC_IDLE;
                srcq[r].delete();
              end
              rows_hold = 0;
              mark      = cycle;
              phase     = 5;
            end
          end
          default: begin
            if (row_list.size() == 0 && cycle > mark + 10) begin
              if (keep_runs == 40) begin
                $display("  kept entries taken by port 1: %0d of %0d, free entries taken at once: %0d, kept head cycles %0d",
                         keep_runs, 40, free_runs, keep_holds);
                finish_test();
              end
              for (int r = 2; r < NUM_PORTS; r++) src_kind[r] = SRC_ROW_RD;
              rows_hold = 1;
              keep_mark = keep_holds;
              mark      = cycle;
              phase     = 0;
            end
          end
        endcase
      end

      // Port 1 is a background requester that the stand-in gives a round
      // credit, so it ranks ahead of port 2 and its row read head waits
      // behind port 0's column reads on other VBAs. Long sequences leave one
      // entry free for long stretches, which is kept for port 1. Once port
      // 2's head has been kept for ROW_KEEP_LIMIT cycles it is no longer
      // kept and must be admitted.
      "row_keep_limit": begin
        for (int r = 0; r < NUM_PORTS; r++) begin
          if (model.keep_count[r] >= ROW_KEEP_LIMIT && limit_kept_prev[r] < ROW_KEEP_LIMIT) begin
            limit_hits++;
            limit_since[r] = cycle;
          end
          if (model.keep_count[r] > ROW_KEEP_LIMIT) begin
            fail($sformatf("port %0d kept for %0d cycles", r, model.keep_count[r]));
          end
          if (last_grant == r && limit_since[r] >= 0) begin
            limit_admits++;
            if (cycle - limit_since[r] > limit_wait_max) limit_wait_max = cycle - limit_since[r];
            limit_since[r] = -1;
          end
          limit_kept_prev[r] = model.keep_count[r];
        end
        if (cycle == 60_000) begin
          $display("  heads kept to the limit %0d, admitted after it %0d, worst wait after it %0d, kept head cycles %0d, row grants %0d %0d %0d",
                   limit_hits, limit_admits, limit_wait_max, keep_holds, grants[0], grants[1],
                   grants[2]);
          if (limit_hits == 0) fail("no row read head was kept up to the limit");
          if (limit_admits + 1 < limit_hits) fail("a head kept up to the limit was not admitted");
          for (int r = 0; r < NUM_PORTS; r++) begin
            if (limit_since[r] >= 0 && cycle - limit_since[r] > 8 * ROW_SEQ) begin
              fail($sformatf("port %0d not admitted %0d cycles after its limit", r,
                             cycle - limit_since[r]));
            end
          end
          finish_test();
        end
      end

      // Everything random, checked against the model cycle by cycle
      "random": begin
        if (cycle % 1500 == 0) begin
          for (int r = 0; r < NUM_REQS; r++) begin
            c.weight[r]  = 8'($urandom_range(4) == 0 ? 0 : $urandom_range(1, 9));
            c.resv_rd[r] = 6'($urandom_range(12));
            c.resv_wr[r] = 5'($urandom_range(6));
            src_kind[r]  = src_kind_e'($urandom_range(4));
            src_vba[r]   = ($urandom_range(2) == 0) ? int'($urandom_range(7)) : -1;
          end
          c.quantum     = 8'($urandom_range(1, 96));
          c.deficit_cap = 16'($urandom_range(64, 2000));
          c.age_cap     = 12'($urandom_range(3) == 0 ? 0 : $urandom_range(8, 400));
          col_hold_min  = $urandom_range(3, 10);
          col_hold_max  = col_hold_min + $urandom_range(100);
          retire_pct    = $urandom_range(30, 100);
        end
        if (cycle % 97 == 0) admit_next = ($urandom_range(9) != 0);
        if (cycle % 211 == 0) begin
          for (int v = 0; v < NUM_VBAS; v++) block_next[v] = ($urandom_range(7) == 0);
        end
        if (cycle % 1500 == 0) begin
          for (int r = 0; r < NUM_REQS; r++) other_on[r] = ($urandom_range(1) == 0);
        end
        if (cycle % 1013 == 0) train_next = ($urandom_range(4) == 0);
        if (cycle == 150_000) begin
          $display("  grants: %0d %0d %0d %0d %0d, aged %0d, kept row head cycles %0d", grants[0],
                   grants[1], grants[2], grants[3], grants[4], aged_grants, keep_holds);
          if (keep_holds == 0) fail("no row read head was kept");
          finish_test();
        end
      end

      default: begin
        $fatal(1, "unknown test %s", test_name);
      end
    endcase
    cfg_next = c;
  endfunction

  // ===========================================================================
  // Test setup and end
  // ===========================================================================
  function automatic void finish_test();
    running = 0;
    if (errors == 0) begin
      $display("TEST PASSED: %s, %0d cycles", test_name, cycle);
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %s, %0d errors", test_name, errors);
    end
  endfunction

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "shares";
    model          = new();
    errors         = 0;
    last_grant     = -1;
    last_grant_req = '0;
    cycle          = 0;
    running        = 0;
    phase          = 0;
    probe_live     = 0;
    probe_count    = 0;
    probe_wait_max = 0;
    keep_mark      = 0;
    keep_runs      = 0;
    limit_hits     = 0;
    limit_admits   = 0;
    limit_wait_max = 0;
    foreach (limit_since[r]) begin
      limit_since[r]     = -1;
      limit_kept_prev[r] = 0;
    end
    free_runs      = 0;
    token_age      = 300;
    rows_free      = 0;
    row_len        = ROW_SEQ;
    token_idx      = -1;
    row_addr_span  = 0;
    row_start_max  = 0;
    token_holds    = 0;
    block_holds    = 0;
    row_block_holds = 0;
    owned_holds    = 0;
    keep_holds     = 0;
    credit_fixed   = 0;
    rows_hold      = 0;
    drop_src       = -1;
    foreach (round_credit[r]) begin
      round_credit[r] = 0;
      fixed_credit[r] = 0;
    end
    held_free_max  = 0;
    foreach (held_free_run[v]) held_free_run[v] = 0;
    held_expect    = '0;
    aged_grants    = 0;
    col_hold_min   = 20;
    col_hold_max   = 80;
    retire_pct     = 90;
    loop_limit     = 0;
    loop_delay     = 0;
    owing_grants   = 0;
    bg_aged_grants = 0;
    bg_space_grants = 0;
    blocked_seen   = 0;
    other_count    = 0;
    block_next     = '0;
    foreach (debt_waits[i]) begin
      debt_waits[i]      = 0;
      debt_wait_max[i]   = 0;
      debt_wait_allow[i] = 0;
    end
    for (int r = 0; r < NUM_REQS; r++) begin
      src_kind[r]    = SRC_IDLE;
      src_vba[r]     = -1;
      head_since[r]  = 0;
      wait_max[r]    = 0;
      last_wait[r]   = 0;
      grants[r]      = 0;
      min_deficit[r] = 0;
      win_cost[r]    = 0;
      loop_out[r]    = 0;
      gap_until[r]   = 0;
    end
    row_gap        = 0;
    foreach (other_on[r]) begin
      other_on[r]     = 0;
      other_grants[r] = 0;
    end

    // Inputs held during reset, driven by the cycle loop
    rst_n                   = 1'b0;
    cur_in.admit_en         = 1;
    cur_in.train            = 0;
    cur_in.owned            = '0;
    cur_in.token_valid      = 0;
    cur_in.token_vba        = 0;
    foreach (cur_in.ent_valid[e]) begin
      cur_in.ent_valid[e] = 0;
      cur_in.ent_vba[e]   = 0;
      cur_in.ent_row[e]   = 0;
      cur_in.ent_src[e]   = 0;
    end
    cur_in.rd_retire        = 0;
    cur_in.rd_retire_src    = 0;
    cur_in.wr_retire        = 0;
    cur_in.wr_retire_src    = 0;
    cur_in.row_retire       = 0;
    cur_in.row_retire_write = 0;
    cur_in.vba_block        = '0;
    foreach (cur_in.row_credit[r]) cur_in.row_credit[r] = 0;
    foreach (cur_in.row_rd_wait[p]) cur_in.row_rd_wait[p] = 0;
    cur_in.other_want       = '0;
    cur_in.other_able       = '0;
    cur_in.other_grant      = -1;
    cur_in.other_row        = 0;
    for (int r = 0; r < NUM_REQS; r++) begin
      cur_in.valid[r] = 0;
      cur_in.req[r]   = '0;
    end
    set_default_cfg();
    admit_next = 1;
    train_next = 0;

    // Per-test configuration
    unique case (test_name)
      "shares", "age_charge", "reweight": begin
        set_weights(8, 4, 2, 2, 1);
        for (int r = 0; r < NUM_PORTS; r++) src_kind[r] = SRC_COL_RD;
      end
      "shares_loop": begin
        set_weights(8, 4, 2, 2, 1);
        for (int r = 0; r < NUM_PORTS; r++) src_kind[r] = SRC_COL_RD_LOOP;
        loop_limit = RB_SLOTS;
        loop_delay = 120;
      end
      "row_gap_shares": begin
        set_weights(8, 4, 2, 2, 1);
        for (int r = 0; r < NUM_PORTS; r++) src_kind[r] = SRC_ROW_RD;
        src_kind[0] = SRC_ROW_RD_GAP;
        row_gap     = 3;
        retire_pct  = 100;
      end
      "shares_mixed": begin
        set_weights(8, 4, 2, 2, 1);
        src_kind[0] = SRC_ROW_RD;
        src_vba[0]  = SRC_LOW_HALF;
        for (int r = 1; r < NUM_PORTS; r++) begin
          src_kind[r] = SRC_COL_MIX;
          src_vba[r]  = SRC_HIGH_HALF;
        end
      end
      "background": begin
        set_weights(8, 4, 2, 0, 1);
        for (int r = 0; r < NUM_PORTS; r++) src_kind[r] = SRC_COL_RD;
      end
      "reserve": begin
        set_weights(8, 1, 1, 1, 1);
        src_kind[0]  = SRC_COL_RD;
        col_hold_min = 100;
        col_hold_max = 200;
      end
      "excl_col_head": begin
        src_kind[0] = SRC_ROW_RD;
        src_vba[0]  = 3;
        retire_pct  = 100;
      end
      "excl_row_head": begin
        src_kind[1] = SRC_COL_RD;
        src_vba[1]  = 5;
        src_kind[2] = SRC_COL_RD;
        src_vba[2]  = 5;
      end
      "block_order": begin
        set_weights(8, 4, 2, 2, 1);
        for (int r = 0; r < NUM_PORTS; r++) src_kind[r] = SRC_ANY;
        src_kind[MAINT_REQ] = SRC_ANY;
        src_vba[MAINT_REQ]  = 7;
        row_addr_span       = 2;
        token_age           = 200;
        retire_pct          = 100;
        col_hold_min        = 4;
        col_hold_max        = 30;
      end
      "train_stop": begin
        src_kind[1]  = SRC_COL_RD;
        src_vba[1]   = 7;
        col_hold_min = 300;
        col_hold_max = 400;
      end
      "channel_shares", "channel_uneven": begin
        set_weights(8, 4, 2, 2, 1);

        // Reserved entries of the other ports cap port 0 below half of one
        // pseudo-channel, so they are left out where port 0 runs on one
        if (test_name == "channel_uneven") begin
          for (int r = 0; r < NUM_REQS; r++) cfg_next.resv_rd[r] = '0;
        end
        for (int r = 0; r < NUM_PORTS; r++) begin
          src_kind[r] = SRC_COL_RD;
          other_on[r] = 1;
        end
        other_count = 1;
      end
      "work_conserve": begin
        set_weights(8, 4, 2, 2, 1);
        for (int r = 0; r < NUM_REQS; r++) cfg_next.resv_rd[r] = '0;
        other_on[0] = 1;
        for (int r = 1; r < NUM_PORTS; r++) begin
          src_kind[r] = SRC_COL_RD;
          other_on[r] = 1;
        end
        other_count      = 1;
        cfg_next.age_cap = 12'd0;
      end
      "vba_block": begin
        set_weights(8, 4, 2, 2, 1);
        src_kind[0] = SRC_ROW_RD;
        for (int r = 1; r < NUM_PORTS; r++) src_kind[r] = SRC_COL_MIX;
        retire_pct = 100;
      end
      "service_debt": begin
        set_weights(8, 4, 2, 2, 1);
        src_kind[1] = SRC_ANY;
        src_kind[3] = SRC_ANY;
        src_kind[4] = SRC_COL_RD;
        rows_free   = 1;
        row_len     = 8;
        other_on[0] = 1;
        other_on[2] = 1;
        col_hold_min = 3;
        col_hold_max = 12;
        retire_pct = 100;
        cfg_next.age_cap = 12'd0;
        cfg_next.quantum = 8'd4;
        cfg_next.deficit_cap = 16'd48;
      end
      "background_rows": begin
        set_weights(8, 3, 2, 0, 0);
        cfg_next.quantum     = 8'd255;
        cfg_next.deficit_cap = 16'd3492;
        cfg_next.age_cap     = 12'd0;
        for (int r = 0; r < 3; r++) begin
          src_kind[r] = SRC_ROW_RD;
          src_vba[r]  = 0;
        end
        retire_pct = 100;
      end
      "reserve_lone", "reserve_even": begin
        for (int r = 0; r < NUM_REQS; r++) begin
          cfg_next.resv_rd[r] = (r == MAINT_REQ) ? 6'd0 : 6'd16;
          cfg_next.resv_wr[r] = (r == MAINT_REQ) ? 5'd0 : 5'd4;
        end
        if (test_name == "reserve_lone") begin
          cfg_next.resv_rd[0] = 6'd0;
          cfg_next.resv_rd[1] = 6'd18;
          cfg_next.resv_rd[2] = 6'd13;
          cfg_next.resv_rd[3] = 6'd14;
          cfg_next.resv_rd[4] = 6'd19;
          cfg_next.resv_wr[0] = 5'd0;
          cfg_next.resv_wr[1] = 5'd0;
          cfg_next.resv_wr[2] = 5'd4;
          cfg_next.resv_wr[3] = 5'd2;
          cfg_next.resv_wr[4] = 5'd1;
        end else begin
          for (int r = 0; r < NUM_PORTS; r++) src_kind[r] = SRC_COL_MIX;
        end
      end
      "row_keep": begin
        set_weights(8, 4, 2, 2, 1);
        src_kind[2]  = SRC_ROW_RD;
        src_kind[3]  = SRC_ROW_RD;
        rows_hold    = 1;
        row_len      = 8;
        retire_pct   = 100;
        credit_fixed = 1;
        fixed_credit = '{8, 4, 2, 2, 0};
      end
      "row_keep_limit": begin
        set_weights(8, 0, 2, 1, 1);
        src_kind[0]  = SRC_COL_RD;
        src_kind[1]  = SRC_ROW_RD;
        src_kind[2]  = SRC_ROW_RD;
        src_vba[0]   = SRC_LOW_HALF;
        src_vba[1]   = SRC_HIGH_HALF;
        src_vba[2]   = SRC_HIGH_HALF;
        row_len      = 4 * ROW_SEQ;
        retire_pct   = 100;
        col_hold_min = 4;
        col_hold_max = 8;
        credit_fixed = 1;
        fixed_credit = '{8, 4, 0, 0, 0};
      end
      "random": begin
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    if (test_name == "age_charge") cfg_next.age_cap = 12'd24;
    cur_in.cfg = cfg_next;
    repeat (4) @(posedge clk);

    // Leave reset with the first cycle's heads in place
    @(negedge clk);
    top_up();
    for (int r = 0; r < NUM_REQS; r++) begin
      cur_in.valid[r] = srcq[r].size() != 0;
      cur_in.req[r]   = cur_in.valid[r] ? srcq[r][0] : '0;
    end
    @(posedge clk);
    rst_n   <= 1'b1;
    running <= 1'b1;
  end

endmodule
