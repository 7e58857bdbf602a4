// =============================================================================
// tb_timing.sv : unit testbench of the interval tracker and arbiter
// =============================================================================

module tb_timing;
  import cou_pkg::*;
  import tb_timing_model_pkg::*;

  localparam int HALF_PERIOD = 500;
  localparam int WATCHDOG_CYCLES = 300_000;
  localparam int MAX_ERRORS = 10;
  localparam int NUM_COL_KINDS = 4;
  localparam int NUM_ROW_KINDS = 5;
  localparam int NUM_KINDS = 10;
  localparam int PREA_INDEX = 2;

  // Column slot sharing of the command arbiter, as specified
  localparam int COL_WINDOW = 64;
  localparam int ROW_FILL = 16;
  localparam int WORK_GRACE = 16;

  localparam cmd_e COL_KINDS[NUM_COL_KINDS] = '{CMD_RD, CMD_RDA, CMD_WR, CMD_WRA};
  localparam cmd_e ROW_KINDS[NUM_ROW_KINDS] = '{CMD_ACT, CMD_PRE, CMD_PREA, CMD_REFPB, CMD_MRS};

  // Traffic plans of the random tracker tests. Column weights are in the
  // order RD, RDA, WR, WRA and row weights ACT, PRE, PREA, REFPB, MRS.
  typedef enum int {
    PLAN_READ,
    PLAN_WRITE,
    PLAN_MIXED,
    PLAN_DRAIN
  } plan_e;

  typedef int col_weights_t[NUM_COL_KINDS];
  typedef int row_weights_t[NUM_ROW_KINDS];

  localparam col_weights_t READ_COL_WEIGHTS = '{60, 25, 0, 0};
  localparam col_weights_t WRITE_COL_WEIGHTS = '{0, 0, 60, 25};
  localparam col_weights_t MIXED_COL_WEIGHTS = '{35, 15, 35, 15};
  localparam col_weights_t DRAIN_COL_WEIGHTS = '{0, 0, 0, 0};
  localparam row_weights_t TRAFFIC_ROW_WEIGHTS = '{55, 25, 2, 12, 1};
  localparam row_weights_t DRAIN_ROW_WEIGHTS = '{0, 60, 25, 0, 15};
  localparam int DRAIN_PERIOD = 2000;
  localparam int DRAIN_CYCLES = 250;

  typedef struct packed {
    cmd_e  kind;
    bank_t bank;
    logic  phase;
  } cand_t;

  // ===========================================================================
  // Clock, resets and timing table
  // ===========================================================================
  logic    clk;
  logic    rst_n;
  logic    arb_rst_n;
  timing_t timing;
  int      cycle;

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // ===========================================================================
  // Tracker driven by the testbench
  // ===========================================================================
  issued_cmd_t [NUM_PHASES-1:0]                d_issued;
  logic        [ NUM_BANKS-1:0]                d_bank_open;
  row_t        [ NUM_BANKS-1:0]                d_bank_row;
  logic        [NUM_PHASES-1:0][NUM_BANKS-1:0] d_ready_act;
  logic        [NUM_PHASES-1:0][NUM_BANKS-1:0] d_ready_pre;
  logic        [NUM_PHASES-1:0][NUM_BANKS-1:0] d_ready_rd;
  logic        [NUM_PHASES-1:0][NUM_BANKS-1:0] d_ready_wr;
  cmd_e                                        d_chk_col_kind;
  bank_t                                       d_chk_col_bank;
  cmd_e                                        d_chk_row_kind;
  bank_t                                       d_chk_row_bank;
  logic        [NUM_PHASES-1:0]                d_chk_col_ok;
  logic        [NUM_PHASES-1:0]                d_chk_row_ok;
  logic        [NUM_PHASES-1:0]                d_chk_col_ok_other;
  logic        [NUM_PHASES-1:0]                d_chk_row_ok_other;
  logic                                        d_path;

  // Each proposal is checked for the issuing path (entry 0) and for the
  // other path (entry 1), which must be refused on a bank it does not own.
  cmd_e        [           1:0]                d_chk_col_kind_v;
  bank_t       [           1:0]                d_chk_col_bank_v;
  cmd_e        [           1:0]                d_chk_row_kind_v;
  bank_t       [           1:0]                d_chk_row_bank_v;
  logic        [           1:0][NUM_PHASES-1:0] d_chk_col_ok_v;
  logic        [           1:0][NUM_PHASES-1:0] d_chk_row_ok_v;
  logic        [NUM_PHASES-1:0]                d_issued_row_path;

  assign d_chk_col_kind_v   = {d_chk_col_kind, d_chk_col_kind};
  assign d_chk_col_bank_v   = {d_chk_col_bank, d_chk_col_bank};
  assign d_chk_row_kind_v   = {d_chk_row_kind, d_chk_row_kind};
  assign d_chk_row_bank_v   = {d_chk_row_bank, d_chk_row_bank};
  assign d_chk_col_ok       = d_chk_col_ok_v[0];
  assign d_chk_row_ok       = d_chk_row_ok_v[0];
  assign d_chk_col_ok_other = d_chk_col_ok_v[1];
  assign d_chk_row_ok_other = d_chk_row_ok_v[1];

  cou_timing_pkg::legal_t                      d_legal;
  logic        [ NUM_BANKS-1:0]                d_bank_row_path;

  cou_timing u_timing (
    .i_clk             (clk),
    .i_rst_n           (rst_n),
    .i_timing          (timing),
    .i_issued          (d_issued),
    .i_issued_row_path (d_issued_row_path),
    .o_bank_open       (d_bank_open),
    .o_bank_row_path   (d_bank_row_path),
    .o_bank_row        (d_bank_row),
    .o_ready_act       (d_ready_act),
    .o_ready_pre       (d_ready_pre),
    .o_ready_rd        (d_ready_rd),
    .o_ready_wr        (d_ready_wr),
    .o_legal           (d_legal)
  );

  // The exact check of the arbiter, on the proposals
  cou_timing_check #(
    .NUM_COL_CHK(2),
    .NUM_ROW_CHK(2)
  ) u_check (
    .i_legal           (d_legal),
    .i_bank_row_path   (d_bank_row_path),
    .i_chk_col_kind    (d_chk_col_kind_v),
    .i_chk_col_bank    (d_chk_col_bank_v),
    .i_chk_col_row_path({!d_path, d_path}),
    .i_chk_row_kind    (d_chk_row_kind_v),
    .i_chk_row_bank    (d_chk_row_bank_v),
    .i_chk_row_row_path({!d_path, d_path}),
    .o_chk_col_ok      (d_chk_col_ok_v),
    .o_chk_row_ok      (d_chk_row_ok_v)
  );

  // ===========================================================================
  // Arbiter with its own tracker
  // ===========================================================================
  // The arbiter has a reset of its own, so a reset of the arbiter alone can
  // leave the tracker (standing in for the DRAM) busy.
  col_cmd_t                                       a_col_cmd;
  logic                                           a_col_grant;
  row_cmd_t                                       a_row_cmd;
  logic                                           a_row_grant;
  row_cmd_t                                       a_rg_act_cmd;
  logic                                           a_rg_act_grant;
  col_cmd_t                                       a_rg_col_cmd;
  logic                                           a_rg_col_grant;
  logic                                           a_rg_col_first;
  logic                                           a_rg_seq_active;
  ref_cmd_t                                       a_ref_cmd;
  logic                                           a_ref_grant;
  row_cmd_t                                       a_mrs_cmd;
  logic                                           a_mrs_grant;
  issued_cmd_t [NUM_PHASES-1:0]                   a_issued;
  logic        [NUM_PHASES-1:0]                   a_issued_row_path;
  logic                                           a_rd_issue_valid;
  rtag_t                                          a_rd_issue_tag;
  logic                                           a_wr_issue_valid;
  logic                                           a_wr_issue_phase;
  wtag_t                                          a_wr_issue_tag;
  logic                                           a_recovered;
  logic                                           a_swept;
  logic                                           a_ready;
  logic        [ NUM_BANKS-1:0]                   a_bank_open;
  row_t        [ NUM_BANKS-1:0]                   a_bank_row;
  logic        [NUM_PHASES-1:0][NUM_BANKS-1:0]    a_ready_act;
  logic        [NUM_PHASES-1:0][NUM_BANKS-1:0]    a_ready_pre;
  logic        [NUM_PHASES-1:0][NUM_BANKS-1:0]    a_ready_rd;
  logic        [NUM_PHASES-1:0][NUM_BANKS-1:0]    a_ready_wr;

  cou_timing_pkg::legal_t                         a_legal;
  logic        [ NUM_BANKS-1:0]                   a_bank_row_path;

  cou_cmd_arb #(
    .OFFER_CHECK(0)
  ) u_cmd_arb (
    .i_clk             (clk),
    .i_rst_n           (arb_rst_n),
    .i_col_cmd         (a_col_cmd),
    .i_col_work        (1'b0),
    .i_hold_rd_next    ('0),
    .i_hold_wr_next    ('0),
    .o_col_grant       (a_col_grant),
    .i_row_cmd         (a_row_cmd),
    .o_row_grant       (a_row_grant),
    .i_rg_act_cmd      (a_rg_act_cmd),
    .o_rg_act_grant    (a_rg_act_grant),
    .i_rg_col_cmd      (a_rg_col_cmd),
    .o_rg_col_grant    (a_rg_col_grant),
    .i_rg_col_first    (a_rg_col_first),
    .i_rg_seq_active   (a_rg_seq_active),
    .i_ref_cmd         (a_ref_cmd),
    .o_ref_grant       (a_ref_grant),
    .i_mrs_cmd         (a_mrs_cmd),
    .o_mrs_grant       (a_mrs_grant),
    .i_legal           (a_legal),
    .i_bank_open       (a_bank_open),
    .i_bank_row_path   (a_bank_row_path),
    .o_issued          (a_issued),
    .o_issued_row_path (a_issued_row_path),
    .o_rd_issue_valid  (a_rd_issue_valid),
    .o_rd_issue_tag    (a_rd_issue_tag),
    .o_wr_issue_valid  (a_wr_issue_valid),
    .o_wr_issue_phase  (a_wr_issue_phase),
    .o_wr_issue_tag    (a_wr_issue_tag),
    .o_recovered       (a_recovered),
    .i_swept           (a_swept),
    .o_ready           (a_ready)
  );

  cou_timing u_arb_timing (
    .i_clk             (clk),
    .i_rst_n           (rst_n),
    .i_timing          (timing),
    .i_issued          (a_issued),
    .i_issued_row_path (a_issued_row_path),
    .o_bank_open       (a_bank_open),
    .o_bank_row_path   (a_bank_row_path),
    .o_bank_row        (a_bank_row),
    .o_ready_act       (a_ready_act),
    .o_ready_pre       (a_ready_pre),
    .o_ready_rd        (a_ready_rd),
    .o_ready_wr        (a_ready_wr),
    .o_legal           (a_legal)
  );

  // PHY interface on the arbiter's commands
  logic                        w_valid;
  logic                        w_phase;
  phy_data_t                   w_data;
  word_mask_t                  w_mask;
  logic       [NUM_PHASES-1:0] phy_cmd_valid;
  cmd_e       [NUM_PHASES-1:0] phy_cmd_kind;
  bank_t      [NUM_PHASES-1:0] phy_cmd_bank;
  row_t       [NUM_PHASES-1:0] phy_cmd_row;
  col_t       [NUM_PHASES-1:0] phy_cmd_col;
  probe_t     [NUM_PHASES-1:0] phy_cmd_probe;
  logic                        phy_wdata_valid;
  logic                        phy_wdata_phase;
  phy_data_t                   phy_wdata;
  word_mask_t                  phy_wmask;

  cou_phy_if u_phy_if (
    .i_clk            (clk),
    .i_rst_n          (arb_rst_n),
    .i_issued         (a_issued),
    .i_wdata_valid    (w_valid),
    .i_wdata_phase    (w_phase),
    .i_wdata          (w_data),
    .i_wmask          (w_mask),
    .o_phy_cmd_valid  (phy_cmd_valid),
    .o_phy_cmd_kind   (phy_cmd_kind),
    .o_phy_cmd_bank   (phy_cmd_bank),
    .o_phy_cmd_row    (phy_cmd_row),
    .o_phy_cmd_col    (phy_cmd_col),
    .o_phy_cmd_probe  (phy_cmd_probe),
    .o_phy_wdata_valid(phy_wdata_valid),
    .o_phy_wdata_phase(phy_wdata_phase),
    .o_phy_wdata      (phy_wdata),
    .o_phy_wmask      (phy_wmask)
  );

  // ===========================================================================
  // Checking helpers
  // ===========================================================================
  timing_model model;
  timing_model model_before;
  int          errors;
  int          check_count;
  int          check_legal;
  int          check_illegal;
  int          ready_count;
  int          issued_count  [NUM_KINDS];
  bit          trace;
  int          sweep_steps;

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
    if (errors >= MAX_ERRORS) begin
      $fatal(1, "too many errors");
    end
  endfunction

  // tCK time of a command granted in this cycle
  function automatic int tck_of(int phase);
    return 2 * (cycle + 1) + phase;
  endfunction

  function automatic int pick_weighted(int weights[], bit present[]);
    int total;
    int draw;
    total = 0;
    foreach (weights[i]) if (present[i]) total += weights[i];
    if (total == 0) return -1;
    draw = $urandom_range(total - 1);
    foreach (weights[i]) begin
      if (present[i]) begin
        if (draw < weights[i]) return i;
        draw -= weights[i];
      end
    end
    return -1;
  endfunction

  function automatic void apply_plusargs(ref timing_t t);
    int value;
    if ($value$plusargs("T_RRDS=%d", value)) t.t_rrds = short_tck_t'(value);
    if ($value$plusargs("T_RRDL=%d", value)) t.t_rrdl = short_tck_t'(value);
    if ($value$plusargs("T_RCDRD=%d", value)) t.t_rcdrd = short_tck_t'(value);
    if ($value$plusargs("T_RCDWR=%d", value)) t.t_rcdwr = short_tck_t'(value);
    if ($value$plusargs("T_CCDS=%d", value)) t.t_ccds = short_tck_t'(value);
    if ($value$plusargs("T_CCDL=%d", value)) t.t_ccdl = short_tck_t'(value);
    if ($value$plusargs("T_FAW=%d", value)) t.t_faw = short_tck_t'(value);
    if ($value$plusargs("T_RC=%d", value)) t.t_rc = short_tck_t'(value);
    if ($value$plusargs("T_RFCPB=%d", value)) t.t_rfcpb = tck_t'(value);
    if ($value$plusargs("T_RREFD=%d", value)) t.t_rrefd = short_tck_t'(value);
    if ($value$plusargs("T_RTW=%d", value)) t.t_rtw = short_tck_t'(value);
    if ($value$plusargs("T_RAS=%d", value)) t.t_ras = short_tck_t'(value);
    if ($value$plusargs("T_RP=%d", value)) t.t_rp = short_tck_t'(value);
    if ($value$plusargs("T_RTP=%d", value)) t.t_rtp = short_tck_t'(value);
    if ($value$plusargs("T_WR=%d", value)) t.t_wr = short_tck_t'(value);
    if ($value$plusargs("T_WTR=%d", value)) t.t_wtr = short_tck_t'(value);
  endfunction

  // Bank state and rows against the model
  function automatic void check_bank_state();
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (d_bank_open[b] !== model.open[b]) begin
        fail($sformatf("bank %0d open %b, model %b", b, d_bank_open[b], model.open[b]));
      end else if (model.open[b] && (d_bank_row[b] !== model.row[b])) begin
        fail($sformatf("bank %0d row %0d, model %0d", b, d_bank_row[b], model.row[b]));
      end
    end
  endfunction

  // The ready vectors may miss the commands of the previous cycle and
  // nothing else, so they must equal the model's answer for this cycle
  // evaluated on the state before that cycle's commands.
  function automatic void check_ready();
    for (int p = 0; p < NUM_PHASES; p++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        bit [3:0] seen;
        bit [3:0] stale;
        seen = {d_ready_act[p][b], d_ready_pre[p][b], d_ready_rd[p][b], d_ready_wr[p][b]};
        stale = {
          model_before.legal(CMD_ACT, b, tck_of(p)),
          model_before.legal(CMD_PRE, b, tck_of(p)),
          model_before.legal(CMD_RD, b, tck_of(p)),
          model_before.legal(CMD_WR, b, tck_of(p))
        };
        ready_count++;
        if ((seen & ~stale) != '0) begin
          fail($sformatf(
               "ready optimistic by more than a cycle: phase %0d bank %0d ACT/PRE/RD/WR %b, model %b",
               p,
               b,
               seen,
               stale
               ));
        end else if ((stale & ~seen) != '0) begin
          fail($sformatf(
               "ready pessimistic beyond the previous cycle: phase %0d bank %0d ACT/PRE/RD/WR %b, model %b",
               p,
               b,
               seen,
               stale
               ));
        end
      end
    end
  endfunction

  // Live timing writes. Intervals that started before a write keep the old
  // value and later ones take the new value, so while intervals of both
  // kinds are open a legal answer of the exact check must meet the smaller
  // of the two values of every register. The tracker's answers are used as
  // the candidates then, and the model is compared exactly again once every
  // interval from before the write has run out.
  localparam int LIVE_WINDOW = 100;
  int      live_left;
  int      live_writes;
  int      live_checks;
  timing_t live_min;

  function automatic void live_compare(cmd_e kind, int b, int p, bit seen, bit seen_other,
                                       ref cand_t cands[$]);
    timing_t keep;
    bit      floor_ok;
    bit      floor_other;
    keep        = model.cfg;
    model.cfg   = live_min;
    floor_ok    = model.legal_path(kind, b, tck_of(p), d_path);
    floor_other = model.legal_path(kind, b, tck_of(p), !d_path);
    model.cfg   = keep;
    live_checks++;
    if (seen && !floor_ok) begin
      fail($sformatf("check allows %s bank %0d phase %0d against both the old and the new timings",
                     kind.name(), b, p));
    end
    if (seen_other && !floor_other) begin
      fail($sformatf("check of the other path allows %s bank %0d phase %0d against both timings",
                     kind.name(), b, p));
    end
    if (seen) cands.push_back('{kind, bank_t'(b), 1'(p)});
  endfunction

  // A new value for one interval register, kept within the relations of the
  // specification (T_CCDS <= T_CCDL, T_RRDS <= T_RRDL)
  function automatic timing_t live_change(timing_t now);
    timing_t next;
    next = now;
    case ($urandom_range(9))
      0: next.t_ccdl = short_tck_t'($urandom_range(int'(now.t_ccds), 8));
      1: next.t_ccds = short_tck_t'($urandom_range(1, int'(now.t_ccdl)));
      2: next.t_rtp = (now.t_rtp == 8) ? 5 : 8;
      3: next.t_rtw = (now.t_rtw == 6) ? 3 : 6;
      4: next.t_wtr = short_tck_t'($urandom_range(2, 10));
      5: next.t_rrdl = short_tck_t'($urandom_range(int'(now.t_rrds), 8));
      6: next.t_rrds = short_tck_t'($urandom_range(1, int'(now.t_rrdl)));
      7: next.t_rcdrd = short_tck_t'($urandom_range(10, 18));
      8: next.t_faw = short_tck_t'($urandom_range(8, 24));
      default: next.t_rrefd = short_tck_t'($urandom_range(3, 12));
    endcase
    return next;
  endfunction

  function automatic timing_t smaller_timings(timing_t first, timing_t second);
    timing_t low;
    low        = first;
    low.t_ccdl = (second.t_ccdl < first.t_ccdl) ? second.t_ccdl : first.t_ccdl;
    low.t_ccds = (second.t_ccds < first.t_ccds) ? second.t_ccds : first.t_ccds;
    low.t_rtp  = (second.t_rtp < first.t_rtp) ? second.t_rtp : first.t_rtp;
    low.t_rtw  = (second.t_rtw < first.t_rtw) ? second.t_rtw : first.t_rtw;
    low.t_wtr  = (second.t_wtr < first.t_wtr) ? second.t_wtr : first.t_wtr;
    low.t_rrdl = (second.t_rrdl < first.t_rrdl) ? second.t_rrdl : first.t_rrdl;
    low.t_rrds = (second.t_rrds < first.t_rrds) ? second.t_rrds : first.t_rrds;
    low.t_rcdrd = (second.t_rcdrd < first.t_rcdrd) ? second.t_rcdrd : first.t_rcdrd;
    low.t_faw  = (second.t_faw < first.t_faw) ? second.t_faw : first.t_faw;
    low.t_rrefd = (second.t_rrefd < first.t_rrefd) ? second.t_rrefd : first.t_rrefd;
    return low;
  endfunction

  // One proposal through the exact check against the model
  function automatic void compare_check(bit is_col, cmd_e kind, int b, ref cand_t cands[$]);
    for (int p = 0; p < NUM_PHASES; p++) begin
      bit seen;
      bit expect_ok;
      bit seen_other;
      bit expect_other;
      seen         = is_col ? d_chk_col_ok[p] : d_chk_row_ok[p];
      seen_other   = is_col ? d_chk_col_ok_other[p] : d_chk_row_ok_other[p];
      if (live_left > 0) begin
        live_compare(kind, b, p, seen, seen_other, cands);
        continue;
      end
      expect_ok    = model.legal_path(kind, b, tck_of(p), d_path);
      expect_other = model.legal_path(kind, b, tck_of(p), !d_path);
      check_count++;
      if (expect_ok) check_legal++;
      else check_illegal++;
      if (seen !== expect_ok) begin
        fail($sformatf(
             "check %s bank %0d phase %0d: %b, model %b", kind.name(), b, p, seen, expect_ok));
      end
      if (seen_other !== expect_other) begin
        fail($sformatf("check of the other path %s bank %0d phase %0d: %b, model %b", kind.name(),
                       b, p, seen_other, expect_other));
      end
      if (expect_ok) cands.push_back('{kind, bank_t'(b), 1'(p)});
    end
  endfunction

  // Every kind and bank through the exact check, collecting the legal ones.
  // The column and row checks are swept together, one pair per step.
  task automatic sweep_check(ref cand_t col_cands[$], ref cand_t row_cands[$]);
    col_cands.delete();
    row_cands.delete();
    for (int step = 0; step < sweep_steps; step++) begin
      int kind_index;
      int bank;
      kind_index     = step / NUM_BANKS;
      bank           = step % NUM_BANKS;
      d_chk_col_kind = COL_KINDS[kind_index%NUM_COL_KINDS];
      d_chk_col_bank = bank_t'(bank);
      d_chk_row_kind = ROW_KINDS[kind_index];
      d_chk_row_bank = bank_t'(bank);
      #1;
      if (kind_index < NUM_COL_KINDS) compare_check(1'b1, d_chk_col_kind, bank, col_cands);
      compare_check(1'b0, d_chk_row_kind, bank, row_cands);
    end

    // Anything that is not a command of the checked class is refused
    d_chk_col_kind = CMD_ACT;
    d_chk_row_kind = CMD_RD;
    #1;
    if ((d_chk_col_ok_v !== '0) || (d_chk_row_ok_v !== '0)) begin
      fail("check accepted a command of the wrong class");
    end
  endtask

  function automatic issued_cmd_t make_cmd(cand_t cand, row_t row_addr, col_t col);
    issued_cmd_t cmd;
    cmd       = '0;
    cmd.valid = 1'b1;
    cmd.kind  = cand.kind;
    cmd.bank  = cand.bank;
    cmd.row   = row_addr;
    cmd.col   = col;
    return cmd;
  endfunction

  // Random choice among the legal candidates, obeying the packing rules
  function automatic void choose_and_issue(
      ref cand_t col_cands[$], ref cand_t row_cands[$], input int col_percent,
      input int row_percent, input col_weights_t col_weights, input row_weights_t row_weights);
    cand_t                        chosen_col;
    cand_t                        chosen_row;
    bit                           have_col;
    bit                           have_row;
    bit                           row_first;
    issued_cmd_t [NUM_PHASES-1:0] issued;

    have_col  = 1'b0;
    have_row  = 1'b0;
    row_first = $urandom_range(1) == 1;

    for (int turn = 0; turn < 2; turn++) begin
      if ((turn == 0) != row_first) begin
        // Column command
        bit    present    [NUM_COL_KINDS];
        cand_t pool       [            $];
        int    kind_index;
        if ($urandom_range(99) >= col_percent) continue;
        foreach (COL_KINDS[k]) present[k] = 1'b0;
        foreach (col_cands[i]) begin
          if (have_row && ((col_cands[i].phase == chosen_row.phase)
                           || (col_cands[i].bank == chosen_row.bank)
                           || (chosen_row.kind inside {CMD_PREA, CMD_MRS})))
            continue;
          foreach (COL_KINDS[k]) if (col_cands[i].kind == COL_KINDS[k]) present[k] = 1'b1;
        end
        kind_index = pick_weighted(col_weights, present);
        if (kind_index < 0) continue;
        foreach (col_cands[i]) begin
          if (col_cands[i].kind != COL_KINDS[kind_index]) continue;
          if (have_row && ((col_cands[i].phase == chosen_row.phase)
                           || (col_cands[i].bank == chosen_row.bank)))
            continue;
          pool.push_back(col_cands[i]);
        end
        chosen_col = pool[$urandom_range(pool.size()-1)];
        have_col   = 1'b1;
      end else begin
        // Row-class command
        bit    present    [NUM_ROW_KINDS];
        cand_t pool       [            $];
        int    kind_index;
        if ($urandom_range(99) >= row_percent) continue;
        foreach (ROW_KINDS[k]) present[k] = 1'b0;
        foreach (row_cands[i]) begin
          if (have_col && ((row_cands[i].phase == chosen_col.phase)
                           || (row_cands[i].bank == chosen_col.bank)
                           || (row_cands[i].kind inside {CMD_PREA, CMD_MRS})))
            continue;
          foreach (ROW_KINDS[k]) if (row_cands[i].kind == ROW_KINDS[k]) present[k] = 1'b1;
        end
        // PREA with every bank closed changes little, so it is rarely taken
        if (!(1'b1 inside {model.open}) && ($urandom_range(19) != 0)) begin
          present[PREA_INDEX] = 1'b0;
        end
        kind_index = pick_weighted(row_weights, present);
        if (kind_index < 0) continue;
        foreach (row_cands[i]) begin
          if (row_cands[i].kind != ROW_KINDS[kind_index]) continue;
          if (have_col && ((row_cands[i].phase == chosen_col.phase)
                           || (row_cands[i].bank == chosen_col.bank)))
            continue;
          pool.push_back(row_cands[i]);
        end
        chosen_row = pool[$urandom_range(pool.size()-1)];
        have_row   = 1'b1;
      end
    end

    // Drive the commands and a random proposal, then update the model
    issued = '0;
    if (have_col) begin
      issued[chosen_col.phase] = make_cmd(chosen_col, row_t'($urandom), col_t'($urandom));
    end
    if (have_row) begin
      issued[chosen_row.phase] = make_cmd(chosen_row, row_t'($urandom), '0);
    end
    d_issued       = issued;
    for (int p = 0; p < NUM_PHASES; p++) begin
      d_issued_row_path[p] = issued[p].valid && d_path
                          && (issued[p].kind inside {CMD_ACT, CMD_RD, CMD_RDA, CMD_WR, CMD_WRA});
    end
    d_chk_col_kind = cmd_e'($urandom_range(CMD_MRS));
    d_chk_col_bank = bank_t'($urandom);
    d_chk_row_kind = cmd_e'($urandom_range(CMD_MRS));
    d_chk_row_bank = bank_t'($urandom);

    model_before   = model.copy();
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (issued[p].valid && trace) begin
        $display("cycle %0d tck %0d: %s bank %0d", cycle, tck_of(p), issued[p].kind.name(),
                 issued[p].bank);
      end
      if (issued[p].valid) begin
        model.commit(issued[p].kind, int'(issued[p].bank), issued[p].row, tck_of(p),
                     d_issued_row_path[p]);
        issued_count[int'(issued[p].kind)]++;
      end
    end
  endfunction

  function automatic void print_summary();
    $display("exact checks %0d (%0d legal, %0d illegal), ready checks %0d", check_count,
             check_legal, check_illegal, ready_count);
    $display("issued: ACT %0d PRE %0d PREA %0d REFPB %0d MRS %0d RD %0d RDA %0d WR %0d WRA %0d",
             issued_count[CMD_ACT], issued_count[CMD_PRE], issued_count[CMD_PREA],
             issued_count[CMD_REFPB], issued_count[CMD_MRS], issued_count[CMD_RD],
             issued_count[CMD_RDA], issued_count[CMD_WR], issued_count[CMD_WRA]);
    $display("arbiter grants: %0d column, %0d row", arb_col_grants, arb_row_grants);
  endfunction

  // The random tracker tests must have compared both outcomes and issued
  // every kind, or they tested nothing
  function automatic void check_tracker_coverage();
    if (check_legal == 0 || check_illegal == 0 || ready_count == 0) begin
      fail("exact check or ready vectors were never compared both ways");
    end
    foreach (COL_KINDS[k]) begin
      if (issued_count[int'(COL_KINDS[k])] == 0)
        fail($sformatf("%s never issued", COL_KINDS[k].name()));
    end
    foreach (ROW_KINDS[k]) begin
      if (issued_count[int'(ROW_KINDS[k])] == 0)
        fail($sformatf("%s never issued", ROW_KINDS[k].name()));
    end
  endfunction

  // ===========================================================================
  // Random test of the tracker alone
  // ===========================================================================
  task automatic run_tracker(int cycles, bit issue_enable, ref bit first_after_reset,
                             input bit live = 1'b0);
    cand_t        col_cands   [$];
    cand_t        row_cands   [$];
    plan_e        plan;
    int           drain_left;
    col_weights_t col_weights;
    row_weights_t row_weights;
    int           next_write;
    bit           write_now;

    plan       = PLAN_MIXED;
    drain_left = 0;
    next_write = 200;
    for (int i = 0; i < cycles; i++) begin
      // A read or write run, a mix, or now and then a drain that lets PREA
      // and MRS become legal
      if (drain_left > 0) begin
        drain_left--;
        if (drain_left == 0) plan = PLAN_MIXED;
      end else if ((i % DRAIN_PERIOD) == DRAIN_PERIOD - DRAIN_CYCLES) begin
        plan       = PLAN_DRAIN;
        drain_left = DRAIN_CYCLES;
      end else if ($urandom_range(99) == 0) begin
        plan = plan_e'($urandom_range(PLAN_MIXED));
      end

      @(negedge clk);
      // A quarter of the cycles issue for the row path, which opens banks
      // of its own and never precharges them explicitly
      d_path = ($urandom_range(3) == 0);

      // A live write takes effect in this cycle. A command granted in it may
      // count its intervals with either value, and later ones with the new.
      write_now = live && (i == next_write);
      if (live_left > 0) live_left--;
      if (write_now) begin
        timing_t next;
        next       = live_change(timing);
        live_min   = smaller_timings(timing, next);
        timing     = next;
        model.cfg  = next;
        live_left  = LIVE_WINDOW;
        live_writes++;
        next_write = i + $urandom_range(150, 400);
      end
      #1;
      check_bank_state();
      if (!first_after_reset && live_left == 0) check_ready();
      first_after_reset = 1'b0;
      sweep_check(col_cands, row_cands);
      if (d_path) begin
        row_cands = row_cands.find(c) with (c.kind != CMD_PRE);
      end
      case (issue_enable ? plan : PLAN_DRAIN)
        PLAN_READ:  col_weights = READ_COL_WEIGHTS;
        PLAN_WRITE: col_weights = WRITE_COL_WEIGHTS;
        PLAN_MIXED: col_weights = MIXED_COL_WEIGHTS;
        default:    col_weights = DRAIN_COL_WEIGHTS;
      endcase
      row_weights = (plan == PLAN_DRAIN) ? DRAIN_ROW_WEIGHTS : TRAFFIC_ROW_WEIGHTS;
      choose_and_issue(col_cands, row_cands, (issue_enable && (plan != PLAN_DRAIN)) ? 85 : 0,
                       !issue_enable ? 0 : (plan == PLAN_DRAIN) ? 90 : 70, col_weights,
                       row_weights);
    end
  endtask

  // Reset is released just after a clock edge, so the next falling edge
  // is in the first cycle out of reset.
  task automatic reset_all(int cycles);
    rst_n     = 1'b0;
    arb_rst_n = 1'b0;
    d_issued  = '0;
    d_issued_row_path = '0;
    repeat (cycles) @(posedge clk);
    #1;
    rst_n     = 1'b1;
    arb_rst_n = 1'b1;
    model.reset();
  endtask

  // Segments of the tracker tests: what comes first, cycles, issue on
  typedef enum int {
    BEFORE_NOTHING,
    BEFORE_RESET,
    BEFORE_REPROGRAM
  } before_e;

  typedef struct packed {
    before_e start;
    int      cycles;
    bit      issue;
  } segment_t;

  task automatic test_tracker(bit reprogram, bit live = 1'b0);
    bit       first;
    timing_t  programmed;
    segment_t segments   [$];

    programmed = TIMING_DEFAULT;
    apply_plusargs(programmed);
    if (reprogram) begin
      // Quiet the channel past every interval and change the table, then
      // reset in mid-traffic and go on from the first cycle after it
      timing = TIMING_DEFAULT;
      segments.push_back('{BEFORE_RESET, 6000, 1'b1});
      segments.push_back('{BEFORE_NOTHING, 400, 1'b0});
      segments.push_back('{BEFORE_REPROGRAM, 4, 1'b0});
      segments.push_back('{BEFORE_NOTHING, 6000, 1'b1});
      segments.push_back('{BEFORE_RESET, 4000, 1'b1});
    end else begin
      timing = programmed;
      segments.push_back('{BEFORE_RESET, 12000, 1'b1});
    end
    model        = new(timing);
    model_before = model.copy();

    foreach (segments[i]) begin
      if (segments[i].start == BEFORE_RESET) begin
        reset_all(4);
        first = 1'b1;
      end else if (segments[i].start == BEFORE_REPROGRAM) begin
        timing    = programmed;
        model.cfg = programmed;
      end
      run_tracker(segments[i].cycles, segments[i].issue, first, live);
    end
    if (live) begin
      $display("live timing writes %0d, exact checks against the smaller values %0d", live_writes,
               live_checks);
      if (live_writes < 20 || live_checks == 0) fail("too few live timing writes");
    end
  endtask

  // ===========================================================================
  // Directed sequences on one bank
  // ===========================================================================
  typedef enum int {
    SEQ_RDA_ACT,
    SEQ_RDA_REFPB,
    SEQ_RDA_PREA_ACT,
    SEQ_WR_RD_RDA_ACT
  } sequence_e;

  localparam int NUM_SEQUENCES = 4;
  localparam int STEP_TIMEOUT = 200;

  int directed_compares;

  // One cycle: compare the tracker with the model, then issue the planned
  // command in the first phase the model allows, giving its tCK or -1
  task automatic directed_cycle(ref bit first, input cmd_e kind, input int bank,
                                output int issued_tck);
    cand_t                        col_cands     [$];
    cand_t                        row_cands     [$];
    cand_t                        pool          [$];
    issued_cmd_t [NUM_PHASES-1:0] issued;
    int                           errors_before;

    errors_before = errors;
    check_bank_state();
    if (!first) check_ready();
    first = 1'b0;
    sweep_check(col_cands, row_cands);
    if (errors == errors_before) directed_compares++;

    pool       = kind inside {CMD_RD, CMD_RDA, CMD_WR, CMD_WRA} ? col_cands : row_cands;
    issued     = '0;
    issued_tck = -1;
    foreach (pool[i]) begin
      if ((pool[i].kind == kind) && ((int'(pool[i].bank) == bank) || (kind == CMD_PREA))) begin
        issued[pool[i].phase] = make_cmd(pool[i], row_t'(bank + 1), col_t'(bank));
        issued_tck            = tck_of(pool[i].phase);
        break;
      end
    end
    d_issued     = issued;
    for (int p = 0; p < NUM_PHASES; p++) begin
      d_issued_row_path[p] = issued[p].valid && d_path && (kind != CMD_PREA);
    end
    model_before = model.copy();
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (issued[p].valid) begin
        if (trace) $display("cycle %0d tck %0d: %s bank %0d", cycle, tck_of(p), kind.name(), bank);
        model.commit(issued[p].kind, int'(issued[p].bank), issued[p].row, tck_of(p),
                     d_issued_row_path[p]);
        issued_count[int'(issued[p].kind)]++;
      end
    end
  endtask

  // Waits for the command to become legal and issues it
  task automatic directed_step(ref bit first, input cmd_e kind, input int bank, output int tck);
    tck = -1;
    for (int i = 0; (i < STEP_TIMEOUT) && (tck < 0); i++) begin
      @(negedge clk);
      directed_cycle(first, kind, bank, tck);
    end
    if (tck < 0) fail($sformatf("%s to bank %0d never became legal", kind.name(), bank));
  endtask

  // RDA after WR to one bank, with tWTR + tRTP below tWR, so the implied
  // precharge waits for the write recovery rather than for tRTP. Every cycle
  // compares all checks and ready vectors, and the closing command must go
  // out exactly when the interval rules allow it.
  task automatic test_rda_after_wr();
    int banks[NUM_SEQUENCES];
    int act_tck;
    int wr_tck;
    int rd_tck;
    int rda_tck;
    int prea_tck;
    int close_tck;
    int precharge_tck;
    int expect_tck;
    int old_rule_tck;
    bit first;

    timing      = TIMING_DEFAULT;
    timing.t_wr = 8'd24;
    apply_plusargs(timing);
    if (int'(timing.t_wtr) + int'(timing.t_rtp) >= int'(timing.t_wr)) begin
      fail("the test needs tWTR + tRTP below tWR");
    end
    model        = new(timing);
    model_before = model.copy();
    reset_all(4);
    first = 1'b1;

    // Banks in different groups, so that sequences do not wait on each other
    banks = '{3, 6, 9, 12};
    for (int s = 0; s < NUM_SEQUENCES; s++) begin
      sequence_e seq;
      int        bank;
      seq      = sequence_e'(s);
      bank     = banks[s];
      prea_tck = -1;
      rd_tck   = -1;

      directed_step(first, CMD_ACT, bank, act_tck);
      directed_step(first, CMD_WR, bank, wr_tck);
      if (seq == SEQ_WR_RD_RDA_ACT) directed_step(first, CMD_RD, bank, rd_tck);
      directed_step(first, CMD_RDA, bank, rda_tck);
      if (seq == SEQ_RDA_PREA_ACT) directed_step(first, CMD_PREA, 0, prea_tck);
      directed_step(first, (seq == SEQ_RDA_REFPB) ? CMD_REFPB : CMD_ACT, bank, close_tck);

      // Implied precharge and the next command from the interval rules
      precharge_tck = rda_tck + int'(timing.t_rtp);
      if (act_tck + int'(timing.t_ras) > precharge_tck)
        precharge_tck = act_tck + int'(timing.t_ras);
      old_rule_tck = precharge_tck + int'(timing.t_rp);
      if (wr_tck + int'(timing.wl) + 2 + int'(timing.t_wr) > precharge_tck) begin
        precharge_tck = wr_tck + int'(timing.wl) + 2 + int'(timing.t_wr);
      end
      expect_tck = precharge_tck + int'(timing.t_rp);
      if (act_tck + int'(timing.t_rc) > expect_tck) expect_tck = act_tck + int'(timing.t_rc);
      if ((prea_tck >= 0) && (prea_tck + int'(timing.t_rp) > expect_tck)) begin
        expect_tck = prea_tck + int'(timing.t_rp);
      end

      $display(
          "%s bank %0d: ACT %0d WR %0d RD %0d RDA %0d PREA %0d, close at %0d (expected %0d, tRTP rule alone %0d)",
          seq.name(), bank, act_tck, wr_tck, rd_tck, rda_tck, prea_tck, close_tck, expect_tck,
          old_rule_tck);
      if (close_tck != expect_tck) begin
        fail($sformatf(
             "%s: closing command at %0d tCK, expected %0d", seq.name(), close_tck, expect_tck));
      end
      if (old_rule_tck >= expect_tck)
        fail($sformatf("%s: write recovery did not bind", seq.name()));
      if ((seq == SEQ_RDA_PREA_ACT) && (prea_tck != precharge_tck)) begin
        fail($sformatf("PREA at %0d tCK, implied precharge at %0d", prea_tck, precharge_tck));
      end

      // Quiet past tRFCpb, so the next sequence starts with every bank idle
      for (int i = 0; i < int'(timing.t_rfcpb) / 2 + 40; i++) begin
        int ignored_tck;
        @(negedge clk);
        directed_cycle(first, CMD_NOP, 0, ignored_tck);
      end
    end
    $display("directed cycles compared without error: %0d", directed_compares);
    if (directed_compares == 0) fail("no cycle was compared");
  endtask

  // ===========================================================================
  // Row-path sequence
  // ===========================================================================
  // The row generator's pattern on two VBAs, a read then a write: ACT A,
  // ACT B, then 64 columns alternating A and B with auto-precharge on the
  // last one to each bank. Each command goes out in the first phase the
  // model allows for the row path, and the times must follow the interval
  // formulas. The column path's check is refused on both banks throughout,
  // and its ACT after the sequence waits for the implied precharges.
  task automatic test_row_sequence();
    int   col_tck[ROW_BEATS];
    int   act_a_tck;
    int   act_b_tck;
    int   act_next_tck;
    int   expect_tck;
    int   rcd;
    int   precharge_tck;
    bit   first;
    bit   write;
    int   bank_a;
    int   bank_b;
    int   bank;
    cmd_e kind;

    timing = TIMING_DEFAULT;
    apply_plusargs(timing);
    model        = new(timing);
    model_before = model.copy();
    reset_all(4);
    first = 1'b1;

    for (int s = 0; s < 2; s++) begin
      write  = (s == 1);
      bank_a = int'(vba_bank_a(vba_t'(s + 1)));
      bank_b = bank_a + 4;
      rcd    = write ? int'(timing.t_rcdwr) : int'(timing.t_rcdrd);
      d_path = 1'b1;

      directed_step(first, CMD_ACT, bank_a, act_a_tck);
      directed_step(first, CMD_ACT, bank_b, act_b_tck);
      if (act_b_tck != act_a_tck + int'(timing.t_rrds)) begin
        fail($sformatf("ACT B at %0d tCK, ACT A at %0d, tRRDS %0d", act_b_tck, act_a_tck,
                       timing.t_rrds));
      end

      for (int i = 0; i < ROW_BEATS; i++) begin
        bank = i[0] ? bank_b : bank_a;
        if (i >= ROW_BEATS - 2) kind = write ? CMD_WRA : CMD_RDA;
        else kind = write ? CMD_WR : CMD_RD;
        directed_step(first, kind, bank, col_tck[i]);

        // Earliest time from the activates, tCCDS, tCCDL within the bank
        // group and the burst length on the bus
        if (i == 0) begin
          expect_tck = act_a_tck + rcd;
        end else begin
          expect_tck = col_tck[i-1] + int'(timing.t_ccds);
          if (col_tck[i-1] + BURST_TCK > expect_tck) expect_tck = col_tck[i-1] + BURST_TCK;
          if ((i >= 2) && (col_tck[i-2] + int'(timing.t_ccdl) > expect_tck)) begin
            expect_tck = col_tck[i-2] + int'(timing.t_ccdl);
          end
          if ((i == 1) && (act_b_tck + rcd > expect_tck)) expect_tck = act_b_tck + rcd;
        end
        if (col_tck[i] != expect_tck) begin
          fail($sformatf("%s column %0d at %0d tCK, expected %0d", write ? "write" : "read", i,
                         col_tck[i], expect_tck));
        end
      end
      if (model.open[bank_a] || model.open[bank_b]) fail("a bank stayed open after the sequence");

      // The column path reopens bank A once the implied precharge and tRC
      // allow it
      d_path = 1'b0;
      directed_step(first, CMD_ACT, bank_a, act_next_tck);
      precharge_tck = col_tck[ROW_BEATS-2]
                    + (write ? int'(timing.wl) + 2 + int'(timing.t_wr) : int'(timing.t_rtp));
      if (act_a_tck + int'(timing.t_ras) > precharge_tck) precharge_tck = act_a_tck + int'(timing.t_ras);
      expect_tck = precharge_tck + int'(timing.t_rp);
      if (act_a_tck + int'(timing.t_rc) > expect_tck) expect_tck = act_a_tck + int'(timing.t_rc);
      $display("%s sequence on banks %0d/%0d: ACT %0d/%0d, columns %0d..%0d, reopen %0d (expected %0d)",
               write ? "write" : "read", bank_a, bank_b, act_a_tck, act_b_tck, col_tck[0],
               col_tck[ROW_BEATS-1], act_next_tck, expect_tck);
      if (act_next_tck != expect_tck) begin
        fail($sformatf("column-path ACT at %0d tCK, expected %0d", act_next_tck, expect_tck));
      end
      directed_step(first, CMD_PRE, bank_a, precharge_tck);

      // Quiet until every bank is idle
      for (int i = 0; i < 60; i++) begin
        int ignored_tck;
        @(negedge clk);
        directed_cycle(first, CMD_NOP, 0, ignored_tck);
      end
    end
    $display("directed cycles compared without error: %0d", directed_compares);
    if (directed_compares == 0) fail("no cycle was compared");
  endtask

  // ===========================================================================
  // Arbiter checking
  // ===========================================================================
  int                           arb_cycles_since_reset;
  issued_cmd_t [NUM_PHASES-1:0] phy_expect_cmd;
  logic                         phy_expect_valid;
  logic                         phy_expect_phase;
  phy_data_t                    phy_expect_data;
  word_mask_t                   phy_expect_mask;

  // The PHY outputs show last cycle's commands and write data, idle after
  // reset
  function automatic void check_phy_and_drive();
    for (int p = 0; p < NUM_PHASES; p++) begin
      if ({phy_cmd_valid[p], phy_cmd_kind[p], phy_cmd_bank[p], phy_cmd_row[p], phy_cmd_col[p],
           phy_cmd_probe[p]} !== phy_expect_cmd[p]) begin
        fail($sformatf(
             "PHY phase %0d shows %b %s, expected %p",
             p,
             phy_cmd_valid[p],
             phy_cmd_kind[p].name(),
             phy_expect_cmd[p]
             ));
      end
    end
    if ((phy_wdata_valid !== phy_expect_valid) || (phy_wdata_phase !== phy_expect_phase)
        || (phy_wdata !== phy_expect_data) || (phy_wmask !== phy_expect_mask)) begin
      fail("PHY write data differs from last cycle's launch");
    end

    w_valid = 1'($urandom);
    w_phase = 1'($urandom);
    for (int w = 0; w < PHY_DATA_W / 32 + 1; w++) w_data = {w_data, 32'($urandom)};
    w_mask           = word_mask_t'($urandom);
    phy_expect_valid = w_valid;
    phy_expect_phase = w_phase;
    phy_expect_data  = w_data;
    phy_expect_mask  = w_mask;
  endfunction

  function automatic void clear_phy_expect();
    phy_expect_cmd   = '0;
    phy_expect_valid = 1'b0;
    phy_expect_phase = 1'b0;
    phy_expect_data  = '0;
    phy_expect_mask  = '0;
  endfunction

  bit arb_prea_done;
  int arb_col_grants;
  int arb_row_grants;
  int arb_rg_col_grants;
  int arb_rg_act_grants;
  int arb_ref_grants;
  int arb_mrs_grants;
  int arb_first_prea_cycle;

  // Column slot state of the arbiter, kept by the testbench
  bit arb_turn_col;
  int arb_window;
  int arb_fill;
  int arb_grace;
  int arb_seq_left;
  int arb_fill_used;
  int arb_window_used;

  // Row-class candidates in priority order
  typedef enum int {
    RC_REF_FORCED,
    RC_RG_ACT,
    RC_COL,
    RC_REF,
    RC_MISC,
    RC_COUNT
  } row_cand_e;

  // Expected arbiter outputs for the offers on its inputs, from the model
  function automatic void arb_check_and_commit();
    bit                           expect_run;
    bit                           expect_prea;
    bit          [NUM_PHASES-1:0] col_legal;
    bit          [NUM_PHASES-1:0] rg_legal;
    bit                           col_offer;
    bit                           rg_offer;
    bit                           rg_first;
    bit                           col_pass;
    bit                           rg_pass;
    bit                           col_busy;
    bit                           window;
    bit                           rg_go;
    bit                           col_path_go;
    bit                           col_go;
    bit                           col_phase;
    col_cmd_t                     col_sel;
    bit                           row_go;
    bit                           row_phase;
    int                           row_pick;
    bit                           cand_valid   [RC_COUNT];
    cmd_e                         cand_kind    [RC_COUNT];
    bank_t                        cand_bank    [RC_COUNT];
    row_t                         cand_row     [RC_COUNT];
    bit                           cand_path    [RC_COUNT];
    issued_cmd_t [NUM_PHASES-1:0] expect_issued;
    bit          [NUM_PHASES-1:0] expect_path;

    check_phy_and_drive();
    expect_run  = (arb_cycles_since_reset >= RECOVERY_CYCLES) && arb_prea_done;
    expect_prea = (arb_cycles_since_reset >= RECOVERY_CYCLES) && !arb_prea_done;

    if (a_recovered !== expect_run) begin
      fail($sformatf("o_recovered %b, expected %b", a_recovered, expect_run));
    end
    if (a_ready !== (expect_run && a_swept)) begin
      fail($sformatf("o_ready %b, expected %b", a_ready, expect_run && a_swept));
    end

    // Column slot: a running sequence owns it, then the column window, then
    // a passing first column, and the column path fills for ROW_FILL cycles
    col_offer = expect_run && a_col_cmd.valid && (a_col_cmd.kind inside {CMD_RD, CMD_RDA, CMD_WR, CMD_WRA});
    rg_offer = expect_run && a_rg_col_cmd.valid
            && (a_rg_col_cmd.kind inside {CMD_RD, CMD_RDA, CMD_WR, CMD_WRA});
    rg_first = rg_offer && a_rg_col_first && !a_rg_seq_active;
    for (int p = 0; p < NUM_PHASES; p++) begin
      col_legal[p] = model.legal_path(a_col_cmd.kind, int'(a_col_cmd.bank), tck_of(p), 1'b0);
      rg_legal[p]  = model.legal_path(a_rg_col_cmd.kind, int'(a_rg_col_cmd.bank), tck_of(p), 1'b1);
    end
    col_pass = col_offer && (col_legal != '0);
    rg_pass  = rg_offer && (rg_legal != '0);
    col_busy = a_col_cmd.valid || a_row_cmd.valid || (arb_grace != 0);
    window   = arb_turn_col && col_busy;
    if (a_rg_seq_active) begin
      rg_go       = rg_offer && rg_pass;
      col_path_go = 1'b0;
    end else begin
      rg_go       = rg_first && !window && rg_pass;
      col_path_go = !rg_go && col_pass
                 && (window || !rg_first || (!rg_pass && (arb_fill < ROW_FILL)));
    end
    if (col_path_go && rg_first && !window) arb_fill_used++;
    if (col_path_go && window) arb_window_used++;
    col_go    = rg_go || col_path_go;
    col_sel   = rg_go ? a_rg_col_cmd : a_col_cmd;
    col_phase = rg_go ? !rg_legal[0] : !col_legal[0];

    // Row class in priority order. A candidate that fails lets the next go.
    foreach (cand_valid[k]) begin
      cand_valid[k] = 1'b0;
      cand_kind[k]  = CMD_NOP;
      cand_bank[k]  = '0;
      cand_row[k]   = '0;
      cand_path[k]  = 1'b0;
    end
    cand_valid[RC_REF_FORCED] = expect_run && a_ref_cmd.valid && a_ref_cmd.forced;
    cand_kind[RC_REF_FORCED]  = CMD_REFPB;
    cand_bank[RC_REF_FORCED]  = a_ref_cmd.bank;
    cand_valid[RC_RG_ACT]     = expect_run && a_rg_act_cmd.valid;
    cand_kind[RC_RG_ACT]      = CMD_ACT;
    cand_bank[RC_RG_ACT]      = a_rg_act_cmd.bank;
    cand_row[RC_RG_ACT]       = a_rg_act_cmd.row;
    cand_path[RC_RG_ACT]      = 1'b1;
    cand_valid[RC_COL]        = expect_run && a_row_cmd.valid;
    cand_kind[RC_COL]         = a_row_cmd.kind;
    cand_bank[RC_COL]         = a_row_cmd.bank;
    cand_row[RC_COL]          = a_row_cmd.row;
    cand_valid[RC_REF]        = expect_run && a_ref_cmd.valid && !a_ref_cmd.forced;
    cand_kind[RC_REF]         = CMD_REFPB;
    cand_bank[RC_REF]         = a_ref_cmd.bank;
    if (expect_prea) begin
      cand_valid[RC_MISC] = 1'b1;
      cand_kind[RC_MISC]  = CMD_PREA;
    end else begin
      cand_valid[RC_MISC] = expect_run && a_mrs_cmd.valid;
      cand_kind[RC_MISC]  = CMD_MRS;
      cand_bank[RC_MISC]  = a_mrs_cmd.bank;
      cand_row[RC_MISC]   = a_mrs_cmd.row;
    end

    row_go    = 1'b0;
    row_phase = 1'b0;
    row_pick  = -1;
    for (int k = 0; k < RC_COUNT; k++) begin
      bit blocked;
      bit phase;
      blocked = col_go && ((cand_bank[k] == col_sel.bank) || (cand_kind[k] inside {CMD_PREA, CMD_MRS}));
      phase = col_go ? !col_phase : !model.legal_path(cand_kind[k], int'(cand_bank[k]), tck_of(0), cand_path[k]);
      if (!row_go && cand_valid[k] && !blocked
          && model.legal_path(cand_kind[k], int'(cand_bank[k]), tck_of(int'(phase)), cand_path[k])) begin
        row_go    = 1'b1;
        row_phase = phase;
        row_pick  = k;
      end
    end

    expect_issued = '0;
    expect_path   = '0;
    if (col_go) begin
      expect_issued[col_phase].valid = 1'b1;
      expect_issued[col_phase].kind  = col_sel.kind;
      expect_issued[col_phase].bank  = col_sel.bank;
      expect_issued[col_phase].row   = col_sel.row;
      expect_issued[col_phase].col   = col_sel.col;
      expect_issued[col_phase].probe = col_sel.probe;
      expect_path[col_phase]         = rg_go;
    end
    if (row_go) begin
      expect_issued[row_phase].valid = 1'b1;
      expect_issued[row_phase].kind  = cand_kind[row_pick];
      expect_issued[row_phase].bank  = cand_bank[row_pick];
      expect_issued[row_phase].row   = cand_row[row_pick];
      expect_path[row_phase]         = cand_path[row_pick];
    end

    if (a_issued !== expect_issued) begin
      fail($sformatf("issued %p, expected %p", a_issued, expect_issued));
    end
    if (a_issued_row_path !== expect_path) begin
      fail($sformatf("issuing path %b, expected %b", a_issued_row_path, expect_path));
    end
    if (a_col_grant !== col_path_go)
      fail($sformatf("column grant %b, expected %b", a_col_grant, col_path_go));
    if (a_rg_col_grant !== rg_go)
      fail($sformatf("row-path column grant %b, expected %b", a_rg_col_grant, rg_go));
    if (a_row_grant !== (row_go && (row_pick == RC_COL))) fail("column-path row grant wrong");
    if (a_rg_act_grant !== (row_go && (row_pick == RC_RG_ACT))) fail("row-path ACT grant wrong");
    if (a_ref_grant !== (row_go && (row_pick inside {RC_REF_FORCED, RC_REF}))) fail("refresh grant wrong");
    if (a_mrs_grant !== (row_go && (row_pick == RC_MISC) && !expect_prea)) fail("MRS grant wrong");
    if (a_rd_issue_valid !== (col_go && (col_sel.kind inside {CMD_RD, CMD_RDA}))) begin
      fail("read issue valid wrong");
    end
    if (a_wr_issue_valid !== (col_go && (col_sel.kind inside {CMD_WR, CMD_WRA}))) begin
      fail("write issue valid wrong");
    end
    if (a_rd_issue_valid && (a_rd_issue_tag !== col_sel.rtag)) fail("read tag wrong");
    if (a_wr_issue_valid && ((a_wr_issue_tag !== col_sel.wtag) || (a_wr_issue_phase !== col_phase))) begin
      fail("write tag or phase wrong");
    end

    phy_expect_cmd = expect_issued;

    // Follow the expected commands, so one mismatch does not cascade
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (expect_issued[p].valid) begin
        model.commit(expect_issued[p].kind, int'(expect_issued[p].bank), expect_issued[p].row,
                     tck_of(p), expect_path[p]);
      end
    end

    // Slot state for the next cycle
    if (a_rg_seq_active) begin
      arb_turn_col = 1'b1;
      arb_window   = 0;
    end else if (arb_turn_col) begin
      if (!col_busy || (arb_window == COL_WINDOW - 1)) arb_turn_col = 1'b0;
      arb_window++;
    end
    if (rg_first && !window && !rg_pass) begin
      if (arb_fill < ROW_FILL) arb_fill++;
    end else begin
      arb_fill = 0;
    end
    if (arb_grace > 0) arb_grace--;
    if (row_go && (row_pick == RC_COL) && (cand_kind[RC_COL] == CMD_ACT)) arb_grace = WORK_GRACE;

    // The row generator's sequence: active from the cycle after its first
    // column's grant to the cycle of its last column's grant
    if (rg_go && a_rg_col_first && !a_rg_seq_active) arb_seq_left = $urandom_range(2, 12);
    else if (rg_go) arb_seq_left--;

    if (col_path_go) arb_col_grants++;
    if (row_go && (row_pick == RC_COL)) arb_row_grants++;
    if (rg_go) arb_rg_col_grants++;
    if (row_go && (row_pick == RC_RG_ACT)) arb_rg_act_grants++;
    if (row_go && (row_pick inside {RC_REF_FORCED, RC_REF})) arb_ref_grants++;
    if (row_go && (row_pick == RC_MISC) && !expect_prea) arb_mrs_grants++;
    if (expect_prea && row_go) begin
      arb_prea_done        = 1'b1;
      arb_first_prea_cycle = arb_cycles_since_reset;
    end
    arb_cycles_since_reset++;
  endfunction

  function automatic void clear_offers();
    a_col_cmd       = '0;
    a_row_cmd       = '0;
    a_rg_act_cmd    = '0;
    a_rg_col_cmd    = '0;
    a_rg_col_first  = 1'b0;
    a_rg_seq_active = 1'b0;
    a_ref_cmd       = '0;
    a_mrs_cmd       = '0;
  endfunction

  // Random offers, mostly to banks where they can be legal and that the
  // offering path owns
  function automatic void random_offers(int col_percent, int row_percent);
    int col_banks   [$];
    int row_banks   [$];
    int closed_banks[$];
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (!model.open[b]) closed_banks.push_back(b);
      else if (model.owner_row[b]) row_banks.push_back(b);
      else col_banks.push_back(b);
    end

    a_col_cmd = '0;
    a_col_cmd.valid = $urandom_range(99) < col_percent;
    a_col_cmd.kind = COL_KINDS[$urandom_range(NUM_COL_KINDS-1)];
    a_col_cmd.bank = ((col_banks.size() > 0) && ($urandom_range(9) < 8)) ?
        bank_t'(col_banks[$urandom_range(col_banks.size()-1)]) : bank_t'($urandom);
    a_col_cmd.row = row_t'($urandom);
    a_col_cmd.col = col_t'($urandom);
    a_col_cmd.probe = probe_t'($urandom);
    a_col_cmd.rtag = rtag_t'({$urandom, $urandom});
    a_col_cmd.wtag = wtag_t'($urandom);

    // Row-path column: the next one of a running sequence, or a first one
    a_rg_seq_active = (arb_seq_left > 0);
    a_rg_col_cmd = '0;
    a_rg_col_cmd.valid = a_rg_seq_active ? ($urandom_range(9) != 0) : ($urandom_range(99) < 30);
    a_rg_col_first = !a_rg_seq_active;
    a_rg_col_cmd.kind = COL_KINDS[$urandom_range(NUM_COL_KINDS-1)];
    a_rg_col_cmd.bank = ((row_banks.size() > 0) && ($urandom_range(9) < 8)) ?
        bank_t'(row_banks[$urandom_range(row_banks.size()-1)]) : bank_t'($urandom);
    a_rg_col_cmd.row = row_t'($urandom);
    a_rg_col_cmd.col = col_t'($urandom);
    a_rg_col_cmd.rtag = rtag_t'({$urandom, $urandom});
    a_rg_col_cmd.wtag = wtag_t'($urandom);

    // Column path ACT or PRE
    a_row_cmd = '0;
    a_row_cmd.valid = $urandom_range(99) < row_percent;
    a_row_cmd.row = row_t'($urandom);
    a_row_cmd.kind = ($urandom_range(9) < 4) ? CMD_PRE : CMD_ACT;
    if ((a_row_cmd.kind == CMD_PRE) && (col_banks.size() > 0)) begin
      a_row_cmd.bank = bank_t'(col_banks[$urandom_range(col_banks.size()-1)]);
    end else if ((a_row_cmd.kind == CMD_ACT) && (closed_banks.size() > 0)) begin
      a_row_cmd.bank = bank_t'(closed_banks[$urandom_range(closed_banks.size()-1)]);
    end else begin
      a_row_cmd.bank = bank_t'($urandom);
    end

    // Row-path ACT, refresh and MRS
    a_rg_act_cmd = '0;
    a_rg_act_cmd.valid = $urandom_range(99) < row_percent / 2;
    a_rg_act_cmd.kind = CMD_ACT;
    a_rg_act_cmd.row = row_t'($urandom);
    a_rg_act_cmd.bank = (closed_banks.size() > 0) ?
        bank_t'(closed_banks[$urandom_range(closed_banks.size()-1)]) : bank_t'($urandom);
    a_ref_cmd = '0;
    a_ref_cmd.valid = $urandom_range(99) < 8;
    a_ref_cmd.forced = $urandom_range(1);
    a_ref_cmd.bank = (closed_banks.size() > 0) ?
        bank_t'(closed_banks[$urandom_range(closed_banks.size()-1)]) : bank_t'($urandom);
    a_mrs_cmd = '0;
    a_mrs_cmd.valid = $urandom_range(99) < 3;
    a_mrs_cmd.kind = CMD_MRS;
    a_mrs_cmd.bank = bank_t'($urandom);
    a_mrs_cmd.row = row_t'($urandom);

    // Software sweep done now and then, so ready follows it both ways
    if ($urandom_range(999) == 0) a_swept = !a_swept;
  endfunction

  task automatic reset_arbiter(int cycles, bit with_tracker);
    arb_rst_n = 1'b0;
    if (with_tracker) rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #1;
    arb_rst_n = 1'b1;
    rst_n     = 1'b1;
    if (with_tracker) model.reset();
    arb_cycles_since_reset = 0;
    arb_prea_done          = 1'b0;
    arb_turn_col           = 1'b0;
    arb_window             = 0;
    arb_fill               = 0;
    arb_grace              = 0;
    arb_seq_left           = 0;
    clear_phy_expect();
  endtask

  task automatic run_arbiter(int cycles, int col_percent, int row_percent);
    for (int i = 0; i < cycles; i++) begin
      @(negedge clk);
      random_offers(col_percent, row_percent);
      #1;
      #1;
      arb_check_and_commit();
    end
  endtask

  // ===========================================================================
  // Arbiter tests
  // ===========================================================================
  task automatic test_arb_random();
    timing = TIMING_DEFAULT;
    apply_plusargs(timing);
    model    = new(timing);
    d_issued = '0;
    a_swept  = 1'b1;
    reset_arbiter(4, 1'b1);
    run_arbiter(RECOVERY_CYCLES + 20000, 80, 60);
    $display("grants: column %0d, column-path row %0d, row-path column %0d, row-path ACT %0d, REFPB %0d, MRS %0d",
             arb_col_grants, arb_row_grants, arb_rg_col_grants, arb_rg_act_grants, arb_ref_grants,
             arb_mrs_grants);
    $display("column grants in a window %0d, filling for a waiting first column %0d",
             arb_window_used, arb_fill_used);
    if (arb_col_grants < 1000 || arb_row_grants < 500 || arb_rg_col_grants < 1000
        || arb_rg_act_grants < 200 || arb_ref_grants < 50
        || arb_window_used < 100 || arb_fill_used < 20) begin
      fail("too few grants of some kind");
    end
  endtask

  // Nothing for RECOVERY_CYCLES, then PREA once it passes, then ready
  task automatic test_arb_recovery();
    int refresh_tck;
    int prea_tck;
    int act_tck;
    int rd_tck;

    int sweep_ref_tck;

    timing   = TIMING_DEFAULT;
    model    = new(timing);
    d_issued = '0;
    a_swept  = 1'b0;

    // Offers wait at the inputs from the first cycle after reset. ACT and
    // RD to bank 3 must then go out at PREA + tRP and ACT + tRCDRD, and the
    // sweep's REFPB to bank 9 after the PREA, while ready stays low until
    // the sweep is reported done.
    reset_arbiter(4, 1'b1);
    prea_tck      = -1;
    act_tck       = -1;
    rd_tck        = -1;
    sweep_ref_tck = -1;
    for (int i = 0; i < RECOVERY_CYCLES + 40; i++) begin
      @(negedge clk);
      clear_offers();
      a_col_cmd.valid = 1'b1;
      a_col_cmd.kind  = CMD_RD;
      a_col_cmd.bank  = 4'd3;
      a_row_cmd.valid = 1'b1;
      a_row_cmd.kind  = CMD_ACT;
      a_row_cmd.bank  = 4'd3;
      a_ref_cmd.valid = (sweep_ref_tck < 0);
      a_ref_cmd.bank  = 4'd9;
      #1;
      #1;
      arb_check_and_commit();
      if ((i < RECOVERY_CYCLES) && ((a_issued != '0) || a_col_grant || a_row_grant || a_ref_grant
                                    || a_recovered || a_ready)) begin
        fail("command, grant or ready during recovery");
      end
      if (a_ready) fail("ready before the refresh sweep is done");
      for (int p = 0; p < NUM_PHASES; p++) begin
        if (a_issued[p].valid && (a_issued[p].kind == CMD_REFPB) && (sweep_ref_tck < 0))
          sweep_ref_tck = tck_of(p);
      end
      if ((i == RECOVERY_CYCLES) && !(a_issued[0].valid && (a_issued[0].kind == CMD_PREA))) begin
        fail("PREA not in phase 0 of the first cycle after recovery");
      end
      for (int p = 0; p < NUM_PHASES; p++) begin
        if (a_issued[p].valid && (a_issued[p].kind == CMD_PREA) && (prea_tck < 0))
          prea_tck = tck_of(p);
        if (a_issued[p].valid && (a_issued[p].kind == CMD_ACT) && (act_tck < 0))
          act_tck = tck_of(p);
        if (a_issued[p].valid && (a_issued[p].kind == CMD_RD) && (rd_tck < 0)) rd_tck = tck_of(p);
      end
    end
    if (arb_first_prea_cycle != RECOVERY_CYCLES) fail("PREA not issued when recovery ended");
    if (act_tck != prea_tck + int'(timing.t_rp))
      fail($sformatf("ACT at %0d, PREA at %0d", act_tck, prea_tck));
    if (rd_tck != act_tck + int'(timing.t_rcdrd))
      fail($sformatf("RD at %0d, ACT at %0d", rd_tck, act_tck));
    if ((sweep_ref_tck < 0) || (sweep_ref_tck <= prea_tck))
      fail($sformatf("sweep REFPB at %0d, PREA at %0d", sweep_ref_tck, prea_tck));
    if (!a_recovered) fail("not recovered after PREA");

    // The sweep ends and ready follows in the same cycle
    @(negedge clk);
    clear_offers();
    a_swept = 1'b1;
    #1;
    arb_check_and_commit();
    if (!a_ready) fail("not ready once recovered and swept");

    // A long refresh is still running when the arbiter alone is reset
    @(negedge clk);
    clear_offers();
    #1;
    arb_check_and_commit();
    timing.t_rfcpb = 16'd1000;
    model.cfg      = timing;
    repeat (4) begin
      @(negedge clk);
      #1;
      #1;
      arb_check_and_commit();
    end
    refresh_tck = -1;
    while (refresh_tck < 0) begin
      @(negedge clk);
      clear_offers();
      a_ref_cmd.valid  = 1'b1;
      a_ref_cmd.forced = 1'b1;
      a_ref_cmd.bank   = 4'd5;
      for (int p = 0; p < NUM_PHASES; p++) begin
        if ((refresh_tck < 0) && model.legal(CMD_REFPB, 5, tck_of(p))) refresh_tck = tck_of(p);
      end
      #1;
      #1;
      arb_check_and_commit();
    end
    @(negedge clk);
    clear_offers();
    #1;
    arb_check_and_commit();

    reset_arbiter(2, 1'b0);
    prea_tck = -1;
    for (int i = 0; i < 700; i++) begin
      @(negedge clk);
      clear_offers();
      #1;
      #1;
      arb_check_and_commit();
      for (int p = 0; p < NUM_PHASES; p++) begin
        if ((prea_tck < 0) && a_issued[p].valid) begin
          prea_tck = tck_of(p);
          if (a_issued[p].kind != CMD_PREA) fail("first command after recovery is not PREA");
        end
      end
    end
    if (prea_tck != refresh_tck + 1000) begin
      fail($sformatf(
           "PREA at %0d tCK, refresh at %0d tCK: expected exactly tRFCpb later",
           prea_tck,
           refresh_tck
           ));
    end
    if (!a_ready) fail("not ready after PREA");

    // MRS waits for every bank idle and goes last among row-class offers
    for (int i = 0; i < 8; i++) begin
      @(negedge clk);
      clear_offers();
      a_mrs_cmd.valid = 1'b1;
      a_mrs_cmd.kind  = CMD_MRS;
      a_mrs_cmd.bank  = 4'd6;
      a_mrs_cmd.row   = row_t'(14'h155);
      if (i == 4) begin
        a_row_cmd.valid = 1'b1;
        a_row_cmd.kind  = CMD_ACT;
        a_row_cmd.bank  = 4'd2;
      end
      #1;
      arb_check_and_commit();
    end
    if (arb_mrs_grants == 0) fail("MRS never granted");
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    string test_name;
    cycle          = 0;
    errors         = 0;
    live_left      = 0;
    live_writes    = 0;
    live_checks    = 0;
    rst_n          = 1'b0;
    arb_rst_n      = 1'b0;
    timing         = TIMING_DEFAULT;
    d_issued       = '0;
    d_issued_row_path = '0;
    d_path         = 1'b0;
    a_swept        = 1'b1;
    clear_offers();
    w_valid        = 1'b0;
    w_phase        = 1'b0;
    w_data         = '0;
    w_mask         = '0;
    d_chk_col_kind = CMD_NOP;
    d_chk_col_bank = '0;
    d_chk_row_kind = CMD_NOP;
    d_chk_row_bank = '0;
    foreach (issued_count[k]) issued_count[k] = 0;

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "rand_tracker";
    trace       = $test$plusargs("TRACE");
    // A variable bound keeps Verilator from unrolling the sweep, which
    // would multiply the build time
    sweep_steps = NUM_ROW_KINDS * NUM_BANKS;
    $display("tb_timing: test %s", test_name);

    case (test_name)
      "rand_tracker":   test_tracker(1'b0);
      "rand_reprogram": test_tracker(1'b1);
      "rand_live_write": test_tracker(1'b0, 1'b1);
      "arb_random":     test_arb_random();
      "arb_recovery":   test_arb_recovery();
      "rda_after_wr":   test_rda_after_wr();
      "row_sequence":   test_row_sequence();
      default:          $fatal(1, "unknown test %s", test_name);
    endcase

    print_summary();
    if (test_name inside {"rand_tracker", "rand_reprogram", "rand_live_write"}) begin
      check_tracker_coverage();
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: test still running after %0d cycles", WATCHDOG_CYCLES);
  end

endmodule
