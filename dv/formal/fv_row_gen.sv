// =============================================================================
// fv_row_gen.sv : row requests issued once, by the choice rules, whole
// =============================================================================

`define FV_INVARIANT(expr) if (LIVE) assume (expr); else assert (expr)
`define FV_PAYLOAD(expr) if (!LIVE) assert (expr)

module fv_row_gen
  import cou_pkg::*;
#(
    parameter bit LIVE        = 1'b0,
    parameter int LIVE_TCK    = 8,
    // Progress steps: sequences of other VBAs that may finish ahead of the
    // watched VBA, and cycles without any finish while a request is held
    parameter int LIVE_AHEAD  = 15,
    parameter int LIVE_GAP    = 31,
    // Size of the progress run: VBAs that receive requests, requesters and
    // the largest weight
    parameter int LIVE_VBAS   = NUM_VBAS,
    parameter int LIVE_REQS   = NUM_REQS,
    parameter int LIVE_WEIGHT = (1 << WEIGHT_W) - 1,
    // Largest ROW_AGE of the progress run. A weight-0 row, or a row of a
    // requester out of credit, reaches the front through the token.
    parameter int LIVE_AGE    = 3
) (
    input logic i_clk,

    // Watched VBA, held by assumption
    input vba_t i_watch,

    // Configuration, admission, tracker, refresh and grants, free each cycle
    input timing_t                                        i_timing,
    input logic        [  NUM_REQS-1:0][WEIGHT_W-1:0]     i_weight,
    input logic        [     AGE_W-1:0]                   i_row_age,
    input logic                                           i_adm_valid,
    input adm_t                                           i_adm,
    input logic                                           i_train_busy,
    input logic        [ NUM_PORTS-1:0]                   i_rsv_ok,
    input logic        [ NUM_PORTS-1:0]                   i_promote,
    input logic        [ NUM_BANKS-1:0]                   i_col_pending,
    input logic        [  NUM_VBAS-1:0]                   i_col_held,
    input logic        [ NUM_BANKS-1:0]                   i_bank_open,
    input logic        [NUM_PHASES-1:0][NUM_BANKS-1:0]    i_ready_act,
    input logic        [NUM_PHASES-1:0][NUM_BANKS-1:0]    i_ready_rd,
    input logic        [NUM_PHASES-1:0][NUM_BANKS-1:0]    i_ready_wr,
    input issued_cmd_t [NUM_PHASES-1:0]                   i_issued,
    input logic        [  NUM_VBAS-1:0]                   i_ref_block,
    input logic        [  NUM_VBAS-1:0]                   i_vba_refreshing,
    input logic                                           i_act_grant,
    input logic                                           i_col_grant
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int SEQ_COLS = ROW_BEATS;
  localparam int IDX_W = $clog2(SEQ_COLS);
  localparam int USED_W = $clog2(ROW_ENTRIES + 1);
  // The reference keeps one request per VBA in flight, so the order of rows
  // within a VBA is left to the choice checks below and to simulation
  localparam int ROW_PER_VBA = 1;
  localparam int LIVE_BOUND = (LIVE_AHEAD + 1) * (LIVE_GAP + 1) - 1;
  localparam int LIVE_W = $clog2(LIVE_BOUND + 2);
  localparam int AHEAD_W = $clog2(LIVE_AHEAD + 2);
  localparam int GAP_W = $clog2(LIVE_GAP + 2);

  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [USED_W-1:0] used_t;
  typedef logic [1:0] count_t;

  // Payload of an admitted request
  typedef struct packed {
    logic     write;
    row_t     row;
    wb_slot_t base;
    req_id_t  src;
    probe_t   probe;
  } entry_t;

  // ===========================================================================
  // Reset in the first cycle only
  // ===========================================================================
  logic rst_n;
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  assign rst_n = started_r;

  // ===========================================================================
  // Watched VBA
  // ===========================================================================
  vba_t watch_r;

  always_ff @(posedge i_clk) begin
    watch_r <= i_watch;
  end

  always_comb begin
    if (started_r) begin
      assume (i_watch == watch_r);
    end
  end

  // ===========================================================================
  // Design under test
  // ===========================================================================
  logic                       retire_valid;
  logic                       retire_write;
  logic       [NUM_VBAS-1:0]  row_pending;
  vba_state_e [NUM_VBAS-1:0]  vba_state;
  logic                       rd_start_valid;
  port_t                      rd_start_port;
  burst_t                     rd_start_burst;
  logic                       token_valid;
  vba_t                       token_vba;
  row_entry_t [ROW_QUEUE_N-1:0] entry;
  logic       [NUM_BANKS-1:0] bank_need;
  row_cmd_t                   act_cmd;
  col_cmd_t                   col_cmd;
  logic                       col_first;
  logic                       seq_active;

  cou_row_gen #(
      .PC(0)
  ) u_row_gen (
      .i_clk             (i_clk),
      .i_rst_n           (rst_n),
      .i_timing          (i_timing),
      .i_weight          (i_weight),
      .i_row_age         (i_row_age),
      .i_adm_valid       (i_adm_valid),
      .i_adm             (i_adm),
      .i_train_busy      (i_train_busy),
      .i_rsv_ok          (i_rsv_ok),
      .i_promote         (i_promote),
      .o_rd_start_valid  (rd_start_valid),
      .o_rd_start_port   (rd_start_port),
      .o_rd_start_burst  (rd_start_burst),
      .i_col_pending     (i_col_pending),
      .i_col_held        (i_col_held),
      .o_row_retire_valid(retire_valid),
      .o_row_retire_write(retire_write),
      .o_row_pending     (row_pending),
      .o_vba_state       (vba_state),
      .o_bank_need       (bank_need),
      .o_token_valid     (token_valid),
      .o_token_vba       (token_vba),
      .o_entry           (entry),
      .i_bank_open       (i_bank_open),
      .i_ready_act       (i_ready_act),
      .i_ready_rd        (i_ready_rd),
      .i_ready_wr        (i_ready_wr),
      .i_issued          (i_issued),
      .i_ref_block       (i_ref_block),
      .i_vba_refreshing  (i_vba_refreshing),
      .o_act_cmd         (act_cmd),
      .i_act_grant       (i_act_grant),
      .o_col_cmd         (col_cmd),
      .i_col_grant       (i_col_grant),
      .o_col_first       (col_first),
      .o_seq_active      (seq_active)
  );

  // ===========================================================================
  // Address helpers, from the interface address map
  // ===========================================================================
  function automatic vba_t vba_of(bank_t bank);
    return {bank[3], bank[1:0]};
  endfunction

  function automatic bank_t bank_of(vba_t vba, logic member_b);
    return {vba[2], member_b, vba[1:0]};
  endfunction

  // Beat i of a request: bank A on even i and bank B on odd i, at column
  // i / 2, in buffer slot i of the request's block, with auto-precharge on
  // the last beat of each bank
  function automatic col_cmd_t column_of(entry_t entry, vba_t vba, idx_t idx);
    col_cmd_t cmd;
    logic     last;
    cmd       = '0;
    last      = (idx >= idx_t'(SEQ_COLS - 2));
    cmd.valid = 1'b1;
    cmd.bank  = bank_of(vba, idx[0]);
    cmd.row   = entry.row;
    cmd.col   = col_t'(idx >> 1);
    cmd.probe = entry.probe;
    if (entry.write) begin
      cmd.kind         = last ? CMD_WRA : CMD_WR;
      cmd.wtag.slot    = {entry.base[WB_SLOT_W-1:WB_OFFSET_W],
                          entry.base[WB_OFFSET_W-1:0] + WB_OFFSET_W'(idx)};
      cmd.wtag.src     = entry.src;
      cmd.wtag.word_en = '1;
    end else begin
      cmd.kind      = last ? CMD_RDA : CMD_RD;
      cmd.rtag.kind = (entry.src == req_id_t'(MAINT_REQ)) ? RTAG_MAINT : RTAG_CLIENT;
      cmd.rtag.src  = entry.src;
      cmd.rtag.slot = rb_slot_t'(entry.base) + rb_slot_t'(idx);
      cmd.rtag.bank = cmd.bank;
      cmd.rtag.row  = entry.row;
      cmd.rtag.col  = cmd.col;
    end
    return cmd;
  endfunction

  // ===========================================================================
  // Reference state
  // ===========================================================================
  // Per VBA: requests admitted and not finished, their directions in
  // admission order, and the activates of the oldest. The watched VBA also
  // keeps the payload of each request.
  count_t [NUM_VBAS-1:0] count_r;
  logic   [NUM_VBAS-1:0] dir_first_r;
  logic   [NUM_VBAS-1:0] dir_second_r;
  logic   [NUM_VBAS-1:0] act_a_r;
  logic   [NUM_VBAS-1:0] act_b_r;
  entry_t                watch_first_r;
  entry_t                watch_second_r;

  // Column stream of the running sequence
  logic                  stream_r;
  vba_t                  stream_vba_r;
  idx_t                  stream_idx_r;

  // Retire pulse owed, and credits as the arbiter counts them
  logic                  retire_r;
  logic                  retire_write_r;
  used_t                 rd_used_r;
  used_t                 wr_used_r;

  // Previous cycle, for the offer rules and the column work of a VBA
  logic   [NUM_VBAS-1:0] col_adm_r;
  logic   [NUM_VBAS-1:0] blocked_r;

  // ACT A of a client row read granted in the last cycle, and its requester
  logic                  start_owed_r;
  req_id_t               start_src_r;
  logic   [NUM_VBAS-1:0] refreshing_r;
  row_cmd_t              act_prev_r;
  logic                  act_wait_r;
  logic                  act_may_drop_r;
  col_cmd_t              col_prev_r;
  logic                  col_wait_r;

  // ===========================================================================
  // Events of this cycle
  // ===========================================================================
  logic   adm_row;
  vba_t   adm_vba;
  entry_t adm_entry;
  logic   act_granted;
  vba_t   act_vba;
  logic   act_member_b;
  logic   col_granted;
  vba_t   col_vba;
  vba_t   seq_vba;
  idx_t   seq_idx;
  logic   seq_write;
  logic   seq_last;
  logic   bank_last;

  assign adm_row = i_adm_valid && i_adm.req.row;
  assign adm_vba = vba_of(i_adm.req.bank);

  // Column work of a VBA: pending in the scheduler, or admitted in this or
  // the previous cycle and not shown yet
  logic [NUM_VBAS-1:0] col_adm_now;
  logic [NUM_VBAS-1:0] col_busy;

  always_comb begin
    col_adm_now = '0;
    if (i_adm_valid && !i_adm.req.row) begin
      col_adm_now[adm_vba] = 1'b1;
    end
    for (int v = 0; v < NUM_VBAS; v++) begin
      col_busy[v] = i_col_pending[bank_of(vba_t'(v), 1'b0)] || i_col_pending[bank_of(vba_t'(v), 1'b1)]
                 || col_adm_now[v] || col_adm_r[v];
    end
  end

  always_comb begin
    adm_entry.write = i_adm.req.write;
    adm_entry.row   = i_adm.req.row_addr;
    adm_entry.base  = i_adm.req.slot;
    adm_entry.src   = i_adm.src;
    adm_entry.probe = i_adm.req.probe;
  end

  assign act_granted  = i_act_grant && act_cmd.valid;
  assign act_vba      = vba_of(act_cmd.bank);
  assign act_member_b = act_cmd.bank[2];

  assign col_granted  = i_col_grant && col_cmd.valid;
  assign col_vba      = vba_of(col_cmd.bank);
  assign seq_vba      = stream_r ? stream_vba_r : col_vba;
  assign seq_idx      = stream_r ? stream_idx_r : '0;
  assign seq_write    = dir_first_r[seq_vba];
  assign seq_last     = col_granted && (seq_idx == idx_t'(SEQ_COLS - 1));
  assign bank_last    = (seq_idx >= idx_t'(SEQ_COLS - 2));

  // ===========================================================================
  // Environment
  // ===========================================================================
  // A row request names bank A of its VBA and is admitted only while its VBA
  // holds no request and its direction has a free entry. The arbiter returns
  // a credit on the retire pulse. Grants go to valid offers only.
  always_comb begin
    if (adm_row) begin
      assume (!i_adm.req.bank[2]);
      assume (count_r[adm_vba] < count_t'(ROW_PER_VBA));
      assume (i_adm.req.write ? (wr_used_r < used_t'(ROW_ENTRIES))
                              : (rd_used_r < used_t'(ROW_ENTRIES)));
    end
    assume (!i_act_grant || act_cmd.valid);
    assume (!i_col_grant || col_cmd.valid);
  end

  // For the progress check the environment is fair: every offer is granted
  // at once, banks are closed and ready, refresh stays away and the
  // intervals are short and constant.
  timing_t                              timing_r;
  logic    [NUM_REQS-1:0][WEIGHT_W-1:0]  weight_r;
  logic    [   AGE_W-1:0]                row_age_r;

  always_ff @(posedge i_clk) begin
    timing_r  <= i_timing;
    weight_r  <= i_weight;
    row_age_r <= i_row_age;
  end

  always_comb begin
    if (LIVE) begin
      if (started_r) begin
        assume (i_timing == timing_r);
        assume (i_weight == weight_r);
        assume (i_row_age == row_age_r);
      end
      assume (32'(i_timing.t_rrds) <= LIVE_TCK);
      assume (32'(i_timing.t_ccds) <= LIVE_TCK);
      assume (32'(i_timing.t_rcdrd) <= LIVE_TCK);
      assume (32'(i_timing.t_rcdwr) <= LIVE_TCK);
      assume (32'(i_timing.t_r2rs) <= LIVE_TCK);
      assume (32'(i_timing.t_w2ws) <= LIVE_TCK);
      assume (i_act_grant == act_cmd.valid);
      assume (i_col_grant == col_cmd.valid);
      assume (i_bank_open == '0);
      assume (i_ready_act == '1);
      assume (i_ref_block == '0);
      assume (i_vba_refreshing == '0);

      // No column work, every port can reserve and none promotes, so the
      // choice runs on the round and the token alone
      assume (32'(i_row_age) <= LIVE_AGE);
      assume (i_col_pending == '0);
      assume (i_col_held == '0);
      assume (i_rsv_ok == '1);
      assume (i_promote == '0);
      assume (!i_adm_valid || i_adm.req.row);

      // Reduced size
      assume (32'(i_watch) < LIVE_VBAS);
      if (adm_row) begin
        assume (32'(adm_vba) < LIVE_VBAS);
        assume (32'(i_adm.src) < LIVE_REQS);
      end
      for (int r = 0; r < NUM_REQS; r++) begin
        assume (32'(i_weight[r]) <= LIVE_WEIGHT);
      end

      // The late phase reports a granted command
      if (i_issued[1].valid) begin
        assume (((i_issued[1].kind == CMD_ACT) && act_granted)
                || (is_col_kind(i_issued[1].kind) && col_granted));
      end
    end
  end

  // ===========================================================================
  // Reference update
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      count_r      <= '0;
      dir_first_r  <= '0;
      dir_second_r <= '0;
      act_a_r      <= '0;
      act_b_r      <= '0;
      stream_r     <= 1'b0;
      stream_vba_r <= '0;
      stream_idx_r <= '0;
      retire_r     <= 1'b0;
      retire_write_r <= 1'b0;
      rd_used_r    <= '0;
      wr_used_r    <= '0;
    end else begin
      for (int v = 0; v < NUM_VBAS; v++) begin
        logic   done;
        logic   push;
        count_t left;
        done = seq_last && (seq_vba == vba_t'(v));
        push = adm_row && (adm_vba == vba_t'(v));
        left = count_r[v] - count_t'(done);

        // Finished request leaves the front
        if (done) begin
          dir_first_r[v] <= dir_second_r[v];
          act_a_r[v]     <= 1'b0;
          act_b_r[v]     <= 1'b0;
        end else if (act_granted && (act_vba == vba_t'(v))) begin
          if (act_member_b) begin
            act_b_r[v] <= 1'b1;
          end else begin
            act_a_r[v] <= 1'b1;
          end
        end

        // New request joins the back
        if (push) begin
          if (left == '0) begin
            dir_first_r[v] <= i_adm.req.write;
          end else begin
            dir_second_r[v] <= i_adm.req.write;
          end
        end
        count_r[v] <= left + count_t'(push);
      end

      // Column stream
      if (col_granted) begin
        stream_r     <= !seq_last;
        stream_vba_r <= seq_vba;
        stream_idx_r <= seq_idx + 1'b1;
      end

      retire_r       <= seq_last;
      retire_write_r <= seq_write;
      rd_used_r      <= rd_used_r + used_t'(adm_row && !i_adm.req.write)
                      - used_t'(retire_r && !retire_write_r);
      wr_used_r      <= wr_used_r + used_t'(adm_row && i_adm.req.write)
                      - used_t'(retire_r && retire_write_r);
    end
  end

  // Payloads of the watched VBA
  always_ff @(posedge i_clk) begin
    if (rst_n) begin
      if (seq_last && (seq_vba == watch_r)) begin
        watch_first_r <= watch_second_r;
      end
      if (adm_row && (adm_vba == watch_r)) begin
        if ((count_r[watch_r] - count_t'(seq_last && (seq_vba == watch_r))) == '0) begin
          watch_first_r <= adm_entry;
        end else begin
          watch_second_r <= adm_entry;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      col_adm_r      <= '0;
      blocked_r      <= '0;
      refreshing_r   <= '0;
      act_wait_r     <= 1'b0;
      act_may_drop_r <= 1'b0;
      col_wait_r     <= 1'b0;
      start_owed_r   <= 1'b0;
    end else begin
      col_adm_r      <= col_adm_now;
      blocked_r      <= i_ref_block | i_vba_refreshing;
      refreshing_r   <= i_vba_refreshing;
      act_wait_r     <= act_cmd.valid && !i_act_grant;
      act_may_drop_r <= !act_member_b && (i_ref_block[act_vba] || i_vba_refreshing[act_vba]);
      col_wait_r     <= col_cmd.valid && !i_col_grant;
      start_owed_r   <= act_granted && !act_member_b && !dir_first_r[act_vba]
                     && (u_row_gen.next_seq_r.src != req_id_t'(MAINT_REQ));
    end
    start_src_r <= u_row_gen.next_seq_r.src;
    act_prev_r <= act_cmd;
    col_prev_r <= col_cmd;
  end

  // Cycles since the watched VBA last finished a sequence while it had work,
  // the sequences of other VBAs finished meanwhile, and the cycles since any
  // sequence finished while a request was held
  logic [ LIVE_W-1:0] idle_r;
  logic [AHEAD_W-1:0] ahead_r;
  logic [  GAP_W-1:0] gap_r;
  logic               watch_done;

  assign watch_done = (count_r[watch_r] == '0) || (seq_last && (seq_vba == watch_r));

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      idle_r  <= '0;
      ahead_r <= '0;
      gap_r   <= '0;
    end else begin
      if (watch_done) begin
        idle_r  <= '0;
        ahead_r <= '0;
      end else begin
        if (idle_r != '1) begin
          idle_r <= idle_r + 1'b1;
        end
        if (seq_last && (ahead_r != '1)) begin
          ahead_r <= ahead_r + 1'b1;
        end
      end
      if ((count_r == '0) || seq_last) begin
        gap_r <= '0;
      end else if (gap_r != '1) begin
        gap_r <= gap_r + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Expected outputs
  // ===========================================================================
  logic       [NUM_BANKS-1:0] need_expect;
  vba_state_e [ NUM_VBAS-1:0] state_expect;
  logic       [ NUM_VBAS-1:0] pending_expect;
  logic       [ NUM_VBAS-1:0] chosen_vba;

  // The row path owns a VBA from the choice of its sequence, held in the
  // generator's next slot until ACT A, to its last column
  always_comb begin
    need_expect = '0;
    for (int v = 0; v < NUM_VBAS; v++) begin
      pending_expect[v] = (count_r[v] != '0);
      chosen_vba[v]     = u_row_gen.next_valid_r && (u_row_gen.next_seq_r.vba == vba_t'(v));
      if (refreshing_r[v]) begin
        state_expect[v] = VBA_REFRESHING;
      end else if (act_a_r[v] || chosen_vba[v]) begin
        state_expect[v] = dir_first_r[v] ? VBA_WRITING : VBA_READING;
      end else begin
        state_expect[v] = VBA_IDLE;
      end
      if (pending_expect[v] && !act_a_r[v] && !col_busy[v] && !i_train_busy) begin
        need_expect[bank_of(vba_t'(v), 1'b0)] = i_bank_open[bank_of(vba_t'(v), 1'b0)];
        need_expect[bank_of(vba_t'(v), 1'b1)] = i_bank_open[bank_of(vba_t'(v), 1'b1)];
      end
    end
  end

  // A withdrawn ACT A: a column request to its VBA arrives before ACT A
  logic act_clash;

  assign act_clash = !act_prev_r.bank[2] && col_adm_now[vba_of(act_prev_r.bank)];

  // Column i of the oldest request of the watched VBA
  col_cmd_t column_expect;

  assign column_expect = column_of(watch_first_r, watch_r, seq_idx);

  // ===========================================================================
  // Properties
  // ===========================================================================
  // The progress run checks progress alone. The checks below hold for every
  // environment, the fair one included, and are proved by the safety runs.
  always_comb begin
    if (rst_n && !LIVE) begin
      // Activates: ACT A only for the oldest request of a VBA with no
      // sequence started, ACT B only after it, with the request's row
      if (act_cmd.valid) begin
        assert (act_cmd.kind == CMD_ACT);
        if (!act_member_b) begin
          assert (!blocked_r[act_vba]);
        end
      end
      if (act_granted) begin
        if (!act_member_b) begin
          assert ((count_r[act_vba] != '0) && !act_a_r[act_vba]);
        end else begin
          assert (act_a_r[act_vba] && !act_b_r[act_vba]);
        end
        if (act_vba == watch_r) begin
          assert (act_cmd.row == watch_first_r.row);
        end
      end
      assert ($countones(act_a_r) <= 2);

      // An offer stays until granted. ACT A may be withdrawn when refresh
      // blocks its VBA or a column request to its VBA arrives.
      if (act_wait_r && !act_may_drop_r && !act_clash) begin
        assert (act_cmd == act_prev_r);
      end
      if (act_wait_r && (act_may_drop_r || act_clash)) begin
        assert (!act_cmd.valid || (act_cmd == act_prev_r));
      end
      if (col_wait_r) begin
        assert (col_cmd == col_prev_r);
      end

      // Columns: a started sequence keeps its column on offer, the first
      // column is flagged and follows both activates, and column i goes to
      // bank A or B by its parity, at column i / 2, with auto-precharge on
      // the last of each bank and the direction of the request
      assert (col_first == (col_cmd.valid && !stream_r));
      assert (seq_active == stream_r);

      // A client row read is reported started in the cycle after the grant
      // of its ACT A, when its choice can no longer be returned, and at no
      // other time
      assert (rd_start_valid == start_owed_r);
      if (rd_start_valid) begin
        assert (rd_start_port == port_t'(start_src_r));
      end
      if (stream_r) begin
        assert (col_cmd.valid);
      end
      if (col_cmd.valid) begin
        assert (is_col_kind(col_cmd.kind));
      end
      if (col_granted) begin
        if (!stream_r) begin
          assert (act_a_r[col_vba] && act_b_r[col_vba]);
        end
        assert (col_vba == seq_vba);
        assert (col_cmd.bank[2] == seq_idx[0]);
        assert (col_cmd.col == col_t'(seq_idx >> 1));
        if (seq_write) begin
          assert (col_cmd.kind == (bank_last ? CMD_WRA : CMD_WR));
        end else begin
          assert (col_cmd.kind == (bank_last ? CMD_RDA : CMD_RD));
        end
        if (seq_vba == watch_r) begin
          assert (col_cmd == column_expect);
        end
      end

      // Retired once, the cycle after the last column, with its direction
      assert (retire_valid == retire_r);
      if (retire_r) begin
        assert (retire_write == retire_write_r);
      end

      // State outputs
      assert (row_pending == pending_expect);
      assert (vba_state == state_expect);
      assert (bank_need == need_expect);

    end
  end

  // Progress under a fair environment. The bound on the wait of the watched
  // VBA is the product of the two steps, which the last check ties to the
  // counters, so no check needs a counter run up to the bound.
  always_comb begin
    if (rst_n && LIVE) begin
      assert (32'(gap_r) <= LIVE_GAP);
      assert (32'(ahead_r) <= LIVE_AHEAD);
      assert (32'(idle_r) <= LIVE_BOUND);
      assert (32'(idle_r) <= 32'(ahead_r) * (LIVE_GAP + 1) + 32'(gap_r));
    end
  end

  // ===========================================================================
  // Invariants for the induction
  // ===========================================================================
  // These tie the reference to the queue entries and the two sequence slots
  // of the generator. They name internal signals, so they follow the RTL.
  // The progress run takes them as assumptions, because the safety run of
  // the same size proves them for every environment, the fair one included.
  // It leaves out the payload, which progress does not read.
  localparam int NUM_ENTRIES = 2 * ROW_ENTRIES;

  logic   [NUM_ENTRIES-1:0] q_valid;
  logic   [NUM_ENTRIES-1:0] q_fresh;
  logic   [NUM_ENTRIES-1:0] q_chosen;
  entry_t [NUM_ENTRIES-1:0] q_entry;
  vba_t   [NUM_ENTRIES-1:0] q_vba;
  entry_t                   next_entry;
  entry_t                   run_entry;
  logic   [NUM_ENTRIES-1:0] slot_entries;

  always_comb begin
    q_valid  = u_row_gen.u_queue.valid_r;
    q_fresh  = u_row_gen.u_queue.fresh_r;
    q_chosen = u_row_gen.u_queue.chosen_r;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      q_vba[e]         = u_row_gen.u_queue.vba_r[e];
      q_entry[e].write = (e >= ROW_ENTRIES);
      q_entry[e].row   = u_row_gen.u_queue.row_r[e];
      q_entry[e].base  = u_row_gen.u_queue.base_r[e];
      q_entry[e].src   = u_row_gen.u_queue.src_r[e];
      q_entry[e].probe = u_row_gen.u_queue.probe_r[e];
    end
    next_entry.write = u_row_gen.next_seq_r.write;
    next_entry.row   = u_row_gen.next_seq_r.row;
    next_entry.base  = u_row_gen.next_seq_r.base;
    next_entry.src   = u_row_gen.next_seq_r.src;
    next_entry.probe = u_row_gen.next_seq_r.probe;
    run_entry.write  = u_row_gen.run_seq_r.write;
    run_entry.row    = u_row_gen.run_seq_r.row;
    run_entry.base   = u_row_gen.run_seq_r.base;
    run_entry.src    = u_row_gen.run_seq_r.src;
    run_entry.probe  = u_row_gen.run_seq_r.probe;
    slot_entries     = (u_row_gen.next_valid_r ? u_row_gen.next_entry_r : '0)
                     | (u_row_gen.run_valid_r ? u_row_gen.run_entry_r : '0);
  end

  always_comb begin
    if (rst_n) begin
      // Entries per VBA and per direction
      for (int v = 0; v < NUM_VBAS; v++) begin
        logic [NUM_ENTRIES-1:0] in_vba;
        for (int e = 0; e < NUM_ENTRIES; e++) begin
          in_vba[e] = q_valid[e] && (q_vba[e] == vba_t'(v));
        end
        `FV_INVARIANT($countones(in_vba) == 32'(count_r[v]));
        `FV_INVARIANT(count_r[v] <= count_t'(ROW_PER_VBA));
      end
      `FV_INVARIANT($countones(q_valid[ROW_ENTRIES-1:0]) + 32'(retire_r && !retire_write_r)
              == 32'(rd_used_r));
      `FV_INVARIANT($countones(q_valid[NUM_ENTRIES-1:ROW_ENTRIES]) + 32'(retire_r && retire_write_r)
              == 32'(wr_used_r));

      // Age order is strict, and so is the choice order of settled entries
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        if (q_valid[e]) begin
          `FV_INVARIANT(!u_row_gen.u_queue.older_r[e][e]);
        end
        for (int j = 0; j < NUM_ENTRIES; j++) begin
          if ((e != j) && q_valid[e] && q_valid[j]) begin
            `FV_INVARIANT(u_row_gen.u_queue.older_r[e][j] != u_row_gen.u_queue.older_r[j][e]);
            if (!q_fresh[e] && !q_fresh[j]) begin
              `FV_INVARIANT(u_row_gen.u_queue.rank_r[e][j] != u_row_gen.u_queue.rank_r[j][e]);
            end
          end
        end
      end

      // An entry is the request of its VBA in the reference
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        if (q_valid[e]) begin
          `FV_INVARIANT((e >= ROW_ENTRIES) == dir_first_r[q_vba[e]]);
          if (q_vba[e] == watch_r) begin
            `FV_PAYLOAD(q_entry[e] == watch_first_r);
          end
        end
      end

      // Column admissions seen by the generator and by the reference
      `FV_INVARIANT(u_row_gen.col_adm_r == col_adm_r);

      // One token, held by a waiting entry, and an entry has started exactly
      // when its ACT A has been granted
      `FV_INVARIANT($countones(u_row_gen.u_queue.token_r) <= 1);
      `FV_INVARIANT((u_row_gen.u_queue.token_r & ~(q_valid & ~q_chosen)) == '0);
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        if (q_valid[e]) begin
          `FV_INVARIANT(u_row_gen.u_queue.started_r[e]
                        == ((u_row_gen.run_valid_r && u_row_gen.run_entry_r[e])
                            || (u_row_gen.next_valid_r && u_row_gen.next_act_a_r
                                && u_row_gen.next_entry_r[e])));
        end
      end
      if (u_row_gen.next_valid_r) begin
        `FV_INVARIANT(u_row_gen.next_first_r
                      == (!u_row_gen.next_seq_r.write
                          && (u_row_gen.next_seq_r.src != req_id_t'(MAINT_REQ))));
      end
      for (int v = 0; v < NUM_VBAS; v++) begin
        if (count_r[v] == '0) begin
          `FV_INVARIANT(!act_a_r[v] && !act_b_r[v]);
        end
      end

      // Chosen entries are the ones in the slots, each the oldest of its VBA
      `FV_INVARIANT(q_chosen == slot_entries);
      `FV_INVARIANT((q_chosen & ~q_valid) == '0);
      if (u_row_gen.next_valid_r) begin
        `FV_INVARIANT($countones(u_row_gen.next_entry_r) == 1);
        for (int e = 0; e < NUM_ENTRIES; e++) begin
          if (u_row_gen.next_entry_r[e]) begin
            `FV_PAYLOAD(next_entry == q_entry[e]);
            `FV_INVARIANT(u_row_gen.next_seq_r.vba == q_vba[e]);
          end
        end
      end else begin
        `FV_INVARIANT(!u_row_gen.next_act_a_r && !u_row_gen.next_act_b_r);
      end
      if (u_row_gen.run_valid_r) begin
        `FV_INVARIANT($countones(u_row_gen.run_entry_r) == 1);
        for (int e = 0; e < NUM_ENTRIES; e++) begin
          if (u_row_gen.run_entry_r[e]) begin
            `FV_PAYLOAD(run_entry == q_entry[e]);
            `FV_INVARIANT(u_row_gen.run_seq_r.vba == q_vba[e]);
          end
        end
      end
      if (u_row_gen.next_valid_r && u_row_gen.run_valid_r) begin
        `FV_INVARIANT(u_row_gen.next_seq_r.vba != u_row_gen.run_seq_r.vba);
      end
      if (u_row_gen.next_act_b_r) begin
        `FV_INVARIANT(u_row_gen.next_act_a_r);
      end

      // Activates of the reference against the slots
      for (int v = 0; v < NUM_VBAS; v++) begin
        logic run_on;
        logic next_on;
        run_on  = u_row_gen.run_valid_r && (u_row_gen.run_seq_r.vba == vba_t'(v));
        next_on = u_row_gen.next_valid_r && (u_row_gen.next_seq_r.vba == vba_t'(v));
        `FV_INVARIANT(act_a_r[v] == (run_on || (next_on && u_row_gen.next_act_a_r)));
        `FV_INVARIANT(act_b_r[v] == (run_on || (next_on && u_row_gen.next_act_b_r)));
      end

      // Offers against the slots
      if (u_row_gen.act_offer_b_r) begin
        `FV_INVARIANT(act_cmd.valid);
      end
      if (act_cmd.valid) begin
        `FV_INVARIANT(u_row_gen.next_valid_r && !u_row_gen.next_act_b_r);
        `FV_INVARIANT(u_row_gen.act_offer_b_r == u_row_gen.next_act_a_r);
        `FV_INVARIANT(act_cmd.bank == bank_of(u_row_gen.next_seq_r.vba, u_row_gen.act_offer_b_r));
        `FV_PAYLOAD(act_cmd.row == u_row_gen.next_seq_r.row);
      end
      if (col_cmd.valid) begin
        `FV_INVARIANT(u_row_gen.run_valid_r);
        `FV_PAYLOAD(col_cmd == column_of(run_entry, u_row_gen.run_seq_r.vba, u_row_gen.run_idx_r));
      end
      if (u_row_gen.run_valid_r && !u_row_gen.run_started_r) begin
        `FV_INVARIANT(u_row_gen.run_idx_r == '0);
      end
      if (stream_r) begin
        `FV_INVARIANT(u_row_gen.run_valid_r);
        `FV_INVARIANT(stream_vba_r == u_row_gen.run_seq_r.vba);
        `FV_INVARIANT(stream_idx_r == u_row_gen.run_idx_r);
      end
      if (retire_r) begin
        `FV_INVARIANT(retire_write == retire_write_r);
      end
    end
  end

  // ===========================================================================
  // Choice rules
  // ===========================================================================
  // A pick is a candidate of the queue: its VBA has no column work, and no
  // column head waits on the row path for it unless it holds the token or
  // must go before the holder by block order. A client row read is first
  // chosen only as its port's oldest unstarted read while the port can
  // reserve, and no candidate ranks ahead of the pick.
  always_comb begin
    if (started_r && !LIVE) begin
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        if (u_row_gen.u_queue.o_pick[e]) begin
          assert (q_valid[e] && !q_chosen[e] && !q_fresh[e]);
          assert (!col_busy[q_vba[e]]);
          assert (!i_col_held[q_vba[e]] || u_row_gen.u_queue.token_path[e]);
          if (u_row_gen.u_queue.client_rd[e] && !u_row_gen.u_queue.started_r[e]) begin
            assert (u_row_gen.u_queue.port_first[e]);
            assert (i_rsv_ok[u_row_gen.u_queue.src_r[e][PORT_W-1:0]]);
          end
          for (int j = 0; j < NUM_ENTRIES; j++) begin
            if ((j != e) && u_row_gen.u_queue.first_cand[j]) begin
              assert (u_row_gen.u_queue.rank_r[e][j]);
            end
          end
        end
      end
      assert (!(i_train_busy && (|u_row_gen.u_queue.o_pick)));
    end
  end

  // Training drops the token, and no row takes it while training runs
  logic train_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      train_r <= 1'b0;
    end else begin
      train_r <= i_train_busy;
    end
  end

  always_comb begin
    if (started_r && train_r) begin
      `FV_INVARIANT(u_row_gen.u_queue.token_r == '0);
    end
  end

  // Progress is stated with training stopped
  always_comb begin
    if (LIVE) begin
      assume (!i_train_busy);
    end
  end

endmodule

`undef FV_INVARIANT
`undef FV_PAYLOAD
