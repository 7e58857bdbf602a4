// =============================================================================
// tb_col_sched.sv : unit testbench of the column scheduler
// =============================================================================

module tb_col_sched;
  import cou_pkg::*;

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam int HALF_PERIOD = 500;
  localparam int MAX_ERRORS = 10;
  localparam int NO_TIME = -100000;
  localparam int RMW_LAT_MIN = 20;
  localparam int RMW_LAT_SPAN = 12;
  localparam int RMW_HOLD = 16;
  localparam int MAINT_SRC = 4;

  // Slack for offers already in the pipeline when a rule takes effect
  localparam int PIPE_SLACK = 3;

  // Latency bounds, in cycles from admission to grant
  localparam int WTR_IDLE_BOUND = 80;
  localparam int WTR_LOAD_BOUND = 200;
  localparam int NEED_WR_BASE = 60;
  localparam int AGE_WR_SLACK = 100;

  // A blocked bank takes no command from the second cycle after the block,
  // and is precharged once the block, stage 1 and the row offer have been
  // registered and the bank's PRE intervals have run out
  localparam int BLOCK_SLACK = 2;
  localparam int BLOCK_PIPE = 4;

  localparam timing_t TM = TIMING_DEFAULT;

  // An aged read waits for its urgency flag, one direction batch, the
  // write-to-read turn and the offer
  localparam int BATCH_CYCLES = 8;
  localparam int AGE_RD_PIPE = 4;
  localparam int WTR_CYCLES = (int'(TM.wl) + 2 + int'(TM.t_wtr) + 1) / 2;
  localparam int AGE_RD_SLACK = AGE_RD_PIPE + BATCH_CYCLES + WTR_CYCLES + PIPE_SLACK;

  // Age after which the bank order of stage 2 no longer passes an entry
  localparam int PASS_AGE = 128;

  localparam int PRE_WAIT_TCK = (int'(TM.t_ras) > int'(TM.wl) + 2 + int'(TM.t_wr))
                              ? int'(TM.t_ras) : int'(TM.wl) + 2 + int'(TM.t_wr);
  localparam int BLOCK_PRE_BOUND = BLOCK_PIPE + (PRE_WAIT_TCK + 1) / 2 + PIPE_SLACK;

  typedef struct {
    bit       write;
    int       bank;
    int       row;
    int       col;
    int       src;
    int       slot;
    bit [7:0] word_en;
    bit [7:0] partial;
    bit       probe;
    longint   adm_cyc;
    int       exp_ver;
    int       prev_wr;
    bit       issued;
    bit       rmw_rd;
    int       rmw_idx;
    longint   rmw_done_cyc;
    longint   grant_cyc;
  } rec_t;

  typedef struct {
    bit       write;
    bit       row_req;
    int       bank;
    int       row;
    int       col;
    int       src;
    bit [7:0] word_en;
    bit [7:0] partial;
    bit       probe;
  } ask_t;

  typedef struct {
    longint due;
    int     idx;
  } done_t;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  logic                                       clk;
  logic                                       rst_n;
  longint                                     cyc;

  sched_cfg_t                                 cfg;
  logic                                       adm_valid;
  adm_t                                       adm;
  logic                                       rd_retire_valid;
  req_id_t                                    rd_retire_src;
  logic                                       wr_retire_valid;
  req_id_t                                    wr_retire_src;
  logic       [ NUM_BANKS-1:0]                bank_pending;
  logic       [ NUM_BANKS-1:0]                bank_need;
  logic       [ NUM_BANKS-1:0]                bank_block;
  logic       [ NUM_BANKS-1:0]                bank_open;
  row_t       [ NUM_BANKS-1:0]                bank_row;
  logic       [NUM_PHASES-1:0][NUM_BANKS-1:0] ready_act;
  logic       [NUM_PHASES-1:0][NUM_BANKS-1:0] ready_pre;
  logic       [NUM_PHASES-1:0][NUM_BANKS-1:0] ready_rd;
  logic       [NUM_PHASES-1:0][NUM_BANKS-1:0] ready_wr;
  col_cmd_t                                   col_cmd;
  logic                                       col_grant;
  row_cmd_t                                   row_cmd;
  logic                                       row_grant;
  logic                                       col_work;
  logic                                       rmw_done_valid;
  rmw_idx_t                                   rmw_done_idx;

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  cou_col_sched u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_cfg            (cfg),
      .i_adm_valid      (adm_valid),
      .i_adm            (adm),
      .o_rd_retire_valid(rd_retire_valid),
      .o_rd_retire_src  (rd_retire_src),
      .o_wr_retire_valid(wr_retire_valid),
      .o_wr_retire_src  (wr_retire_src),
      .o_bank_pending   (bank_pending),
      .i_bank_need      (bank_need),
      .i_bank_block     (bank_block),
      .i_bank_open      (bank_open),
      .i_bank_row       (bank_row),
      .i_ready_act      (ready_act),
      .i_ready_pre      (ready_pre),
      .i_ready_rd       (ready_rd),
      .i_ready_wr       (ready_wr),
      .o_col_cmd        (col_cmd),
      .i_col_grant      (col_grant),
      .o_row_cmd        (row_cmd),
      .i_row_grant      (row_grant),
      .o_work           (col_work),
      .i_rmw_done_valid (rmw_done_valid),
      .i_rmw_done_idx   (rmw_done_idx)
  );

  // ===========================================================================
  // Bank and interval model (times in tCK)
  // ===========================================================================
  bit m_open     [ NUM_BANKS];
  int m_row      [ NUM_BANKS];
  int t_act      [ NUM_BANKS];
  int t_pre      [ NUM_BANKS];
  int t_rd       [ NUM_BANKS];
  int t_wr       [ NUM_BANKS];
  int t_act_grp  [NUM_GROUPS];
  int t_col_grp  [NUM_GROUPS];
  int t_faw      [         4];
  int t_act_last;
  int t_col_last;
  int t_rd_last;
  int t_wr_last;
  int bus_free;

  function automatic bit legal(cmd_e kind, int b, int t);
    int g;
    g = b / 4;
    unique case (kind)
      CMD_ACT:
      return !m_open[b]
                   && (t >= t_pre[b] + int'(TM.t_rp))
                   && (t >= t_act[b] + int'(TM.t_rc))
                   && (t >= t_act_last + int'(TM.t_rrds))
                   && (t >= t_act_grp[g] + int'(TM.t_rrdl))
                   && (t >= t_faw[3] + int'(TM.t_faw));
      CMD_PRE:
      return m_open[b]
                   && (t >= t_act[b] + int'(TM.t_ras))
                   && (t >= t_rd[b] + int'(TM.t_rtp))
                   && (t >= t_wr[b] + int'(TM.wl) + 2 + int'(TM.t_wr));
      CMD_RD:
      return m_open[b]
                   && (t >= t_act[b] + int'(TM.t_rcdrd))
                   && (t >= t_col_last + int'(TM.t_ccds))
                   && (t >= t_col_grp[g] + int'(TM.t_ccdl))
                   && (t >= t_wr_last + int'(TM.wl) + 2 + int'(TM.t_wtr))
                   && (t + int'(TM.rl) >= bus_free);
      CMD_WR:
      return m_open[b]
                   && (t >= t_act[b] + int'(TM.t_rcdwr))
                   && (t >= t_col_last + int'(TM.t_ccds))
                   && (t >= t_col_grp[g] + int'(TM.t_ccdl))
                   && (t >= t_rd_last + int'(TM.t_rtw))
                   && (t + int'(TM.wl) >= bus_free);
      default: return 1'b0;
    endcase
  endfunction

  task automatic apply_cmd(cmd_e kind, int b, int row, int t);
    int g;
    g = b / 4;
    unique case (kind)
      CMD_ACT: begin
        m_open[b]    = 1'b1;
        m_row[b]     = row;
        t_act[b]     = t;
        t_act_last   = t;
        t_act_grp[g] = t;
        t_faw[3]     = t_faw[2];
        t_faw[2]     = t_faw[1];
        t_faw[1]     = t_faw[0];
        t_faw[0]     = t;
      end
      CMD_PRE: begin
        m_open[b] = 1'b0;
        t_pre[b]  = t;
      end
      CMD_RD: begin
        t_rd[b]      = t;
        t_rd_last    = t;
        t_col_last   = t;
        t_col_grp[g] = t;
        bus_free     = t + int'(TM.rl) + 2;
      end
      CMD_WR: begin
        t_wr[b]      = t;
        t_wr_last    = t;
        t_col_last   = t;
        t_col_grp[g] = t;
        bus_free     = t + int'(TM.wl) + 2;
      end
      default: ;
    endcase
  endtask

  task automatic model_reset();
    for (int b = 0; b < NUM_BANKS; b++) begin
      m_open[b] = 1'b0;
      m_row[b]  = 0;
      t_act[b]  = NO_TIME;
      t_pre[b]  = NO_TIME;
      t_rd[b]   = NO_TIME;
      t_wr[b]   = NO_TIME;
    end
    for (int g = 0; g < NUM_GROUPS; g++) begin
      t_act_grp[g] = NO_TIME;
      t_col_grp[g] = NO_TIME;
    end
    for (int k = 0; k < 4; k++) begin
      t_faw[k] = NO_TIME;
    end
    t_act_last = NO_TIME;
    t_col_last = NO_TIME;
    t_rd_last  = NO_TIME;
    t_wr_last  = NO_TIME;
    bus_free   = NO_TIME;
  endtask

  // ===========================================================================
  // Command arbiter stand-in
  // ===========================================================================
  // An offer is granted in the cycle it is shown when the model finds it
  // legal in some phase and the random refusal lets it through. A row
  // command takes the other phase from a granted column command.
  logic       refuse_col;
  logic       refuse_row;
  logic [1:0] col_ph_ok;
  logic [1:0] row_ph_ok;
  int         col_phase;
  int         row_phase;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      col_ph_ok[p] = col_cmd.valid &&
          legal(col_cmd.kind, int'(col_cmd.bank), 2 * int'(cyc + 1) + p);
    end
    col_grant = rst_n && !refuse_col && (|col_ph_ok);
    col_phase = col_ph_ok[0] ? 0 : 1;
    for (int p = 0; p < 2; p++) begin
      row_ph_ok[p] = row_cmd.valid && legal(row_cmd.kind, int'(row_cmd.bank), 2 * int'(cyc + 1) +
                                            p) && !(col_grant && (col_phase == p));
    end
    row_grant = rst_n && !refuse_row && (|row_ph_ok)
              && !(col_grant && (col_cmd.bank == row_cmd.bank));
    row_phase = row_ph_ok[0] ? 0 : 1;
  end

  // ===========================================================================
  // Scoreboard state
  // ===========================================================================
  rec_t   recs              [        $];
  ask_t   ask_q             [        $];
  done_t  done_q            [        $];
  int     rd_by_slot        [int];
  int     wr_by_slot        [int];
  int     adm_last_wr       [int];
  int     mem_ver           [int];
  int     rmw_owner         [RMW_SLOTS];
  longint rmw_free_cyc      [RMW_SLOTS];
  int     bank_cnt          [NUM_BANKS];
  int     src_cnt           [ NUM_REQS];
  int     out_rd;
  int     out_wr;
  int     unissued_rd;
  int     unissued_wr;
  int     issued_total;
  int     dropped_total;
  int     rmw_total;
  int     row_ignored;
  int     errors;
  int     refuse_default;
  int     refuse_col_pct;
  int     refuse_row_pct;
  int     rd_slot_next      [ NUM_REQS];
  int     wr_slot_next      [ NUM_REQS];
  bit     exp_rd_retire;
  int     exp_rd_retire_src;
  bit     exp_wr_retire;
  int     exp_wr_retire_src;

  // Grant log for the directed checks
  int     last_col_id;
  cmd_e   last_col_kind;
  bit     col_granted_now;
  bit     row_granted_now;
  cmd_e   last_row_kind;
  int     last_row_bank;

  function automatic int block_key(int bank, int row, int col);
    return (bank << 19) | (row << 5) | col;
  endfunction

  task automatic fail(string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cyc, msg);
    if (errors >= MAX_ERRORS) begin
      $fatal(1, "too many errors");
    end
  endtask

  // ===========================================================================
  // Grant checks
  // ===========================================================================
  task automatic final_issue(int id);
    recs[id].issued    = 1'b1;
    recs[id].grant_cyc = cyc;
    bank_cnt[recs[id].bank]--;
    src_cnt[recs[id].src]--;
    issued_total++;
  endtask

  task automatic grant_read(int id);
    int key;
    int got;
    key = block_key(recs[id].bank, recs[id].row, recs[id].col);
    got = mem_ver.exists(key) ? mem_ver[key] : -1;
    if (got != recs[id].exp_ver) begin
      fail($sformatf(
           "read %0d of block %0h sees write %0d, admission order gives %0d",
           id,
           key,
           got,
           recs[id].exp_ver
           ));
    end
    final_issue(id);
    unissued_rd--;
    rd_by_slot.delete(recs[id].src * RB_SLOTS + recs[id].slot);
    exp_rd_retire     = 1'b1;
    exp_rd_retire_src = recs[id].src;
  endtask

  task automatic grant_write(int id);
    int key;
    int got;
    key = block_key(recs[id].bank, recs[id].row, recs[id].col);
    got = mem_ver.exists(key) ? mem_ver[key] : -1;
    if (got != recs[id].prev_wr) begin
      fail($sformatf(
           "write %0d of block %0h follows write %0d, admission order gives %0d",
           id,
           key,
           got,
           recs[id].prev_wr
           ));
    end
    mem_ver[key] = id;
    final_issue(id);
    unissued_wr--;
    wr_by_slot.delete(recs[id].slot);
    exp_wr_retire     = 1'b1;
    exp_wr_retire_src = recs[id].src;
  endtask

  // Column grant: identify the request and check every field of the offer
  task automatic check_col_grant();
    int id;
    int key;
    int got;
    id = -1;
    if (col_cmd.kind == CMD_RD && col_cmd.rtag.kind == RTAG_RMW) begin
      // The oldest partial write of this source and block still owing its read
      for (int k = 0; k < recs.size(); k++) begin
        if (id < 0 && recs[k].write && !recs[k].issued && (recs[k].partial != 0)
            && !recs[k].rmw_rd && recs[k].src == int'(col_cmd.rtag.src)
            && recs[k].bank == int'(col_cmd.bank) && recs[k].row == int'(col_cmd.row)
            && recs[k].col == int'(col_cmd.col)) begin
          id = k;
        end
      end
      if (id < 0) begin
        fail("RMW read with no partial write waiting for it");
        return;
      end
      if (rmw_owner[col_cmd.rtag.rmw] >= 0) begin
        fail($sformatf(
             "RMW index %0d reused while owned by write %0d",
             col_cmd.rtag.rmw,
             rmw_owner[col_cmd.rtag.rmw]
             ));
      end
      if (cyc < rmw_free_cyc[col_cmd.rtag.rmw] + RMW_HOLD) begin
        fail($sformatf(
             "RMW index %0d reused %0d cycles after its write",
             col_cmd.rtag.rmw,
             cyc - rmw_free_cyc[col_cmd.rtag.rmw]
             ));
      end
      key = block_key(recs[id].bank, recs[id].row, recs[id].col);
      got = mem_ver.exists(key) ? mem_ver[key] : -1;
      if (got != recs[id].prev_wr) begin
        fail($sformatf(
             "RMW read of write %0d sees write %0d, admission order gives %0d",
             id,
             got,
             recs[id].prev_wr
             ));
      end
      if (col_cmd.rtag.bank != col_cmd.bank || col_cmd.rtag.row != col_cmd.row
          || col_cmd.rtag.col != col_cmd.col) begin
        fail("RMW read tag address differs from the command");
      end
      recs[id].rmw_rd = 1'b1;
      recs[id].rmw_idx = int'(col_cmd.rtag.rmw);
      rmw_owner[col_cmd.rtag.rmw] = id;
      rmw_total++;
      begin
        done_t d;
        int    pos;
        d.due = cyc + RMW_LAT_MIN + longint'($urandom_range(RMW_LAT_SPAN));
        d.idx = int'(col_cmd.rtag.rmw);
        pos   = done_q.size();
        for (int k = done_q.size() - 1; k >= 0; k--) begin
          if (done_q[k].due > d.due) begin
            pos = k;
          end
        end
        done_q.insert(pos, d);
      end
    end else if (col_cmd.kind == CMD_RD) begin
      if (!rd_by_slot.exists(int'(col_cmd.rtag.src) * RB_SLOTS + int'(col_cmd.rtag.slot))) begin
        fail($sformatf(
             "read grant for src %0d slot %0d matches no waiting read",
             col_cmd.rtag.src,
             col_cmd.rtag.slot
             ));
        return;
      end
      id = rd_by_slot[int'(col_cmd.rtag.src)*RB_SLOTS+int'(col_cmd.rtag.slot)];
      if (recs[id].issued || recs[id].write) begin
        fail($sformatf("read %0d granted twice", id));
      end
      if (col_cmd.rtag.kind != ((recs[id].src == MAINT_SRC) ? RTAG_MAINT : RTAG_CLIENT)) begin
        fail($sformatf("read %0d has tag kind %0d", id, col_cmd.rtag.kind));
      end
      if (int'(col_cmd.bank) != recs[id].bank || int'(col_cmd.row) != recs[id].row
          || int'(col_cmd.col) != recs[id].col || col_cmd.probe != recs[id].probe
          || col_cmd.rtag.bank != col_cmd.bank || col_cmd.rtag.row != col_cmd.row
          || col_cmd.rtag.col != col_cmd.col) begin
        fail($sformatf("read %0d address or tag differs from its request", id));
      end
      grant_read(id);
    end else if (col_cmd.kind == CMD_WR) begin
      if (!wr_by_slot.exists(int'(col_cmd.wtag.slot))) begin
        fail($sformatf("write grant for slot %0d matches no waiting write", col_cmd.wtag.slot));
        return;
      end
      id = wr_by_slot[int'(col_cmd.wtag.slot)];
      if (recs[id].issued || !recs[id].write) begin
        fail($sformatf("write %0d granted twice", id));
      end
      if (int'(col_cmd.bank) != recs[id].bank || int'(col_cmd.row) != recs[id].row
          || int'(col_cmd.col) != recs[id].col || col_cmd.probe != recs[id].probe
          || int'(col_cmd.wtag.src) != recs[id].src || col_cmd.wtag.word_en != recs[id].word_en) begin
        fail($sformatf("write %0d address or tag differs from its request", id));
      end
      if (recs[id].partial != 0) begin
        if (!col_cmd.wtag.merge || !recs[id].rmw_rd
            || int'(col_cmd.wtag.rmw) != recs[id].rmw_idx) begin
          fail($sformatf(
               "partial write %0d issued without its merge (merge %0b, rmw %0d)",
               id,
               col_cmd.wtag.merge,
               col_cmd.wtag.rmw
               ));
        end else if (recs[id].rmw_done_cyc < 0 || recs[id].rmw_done_cyc >= cyc) begin
          fail($sformatf("partial write %0d issued before its merge data", id));
        end
        rmw_owner[recs[id].rmw_idx]    = -1;
        rmw_free_cyc[recs[id].rmw_idx] = cyc;
      end else if (col_cmd.wtag.merge) begin
        fail($sformatf("full write %0d issued as a merge", id));
      end
      grant_write(id);
    end else begin
      fail($sformatf("column offer of kind %0d", col_cmd.kind));
    end
    last_col_id   = id;
    last_col_kind = col_cmd.kind;
  endtask

  // ===========================================================================
  // Cycle model
  // ===========================================================================
  // Checks run against the state before this cycle's grants and admission,
  // then grants and admissions update it and the next inputs are driven.
  always @(posedge clk) begin
    if (!rst_n) begin
      cyc <= cyc + 1;
    end else begin
      col_granted_now = 1'b0;
      row_granted_now = 1'b0;

      // Pending banks: requests admitted before this cycle and not issued
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (bank_pending[b] != (bank_cnt[b] != 0)) begin
          fail($sformatf(
               "bank %0d pending %0b with %0d requests waiting", b, bank_pending[b], bank_cnt[b]));
        end
      end

      // Offers must match the bank state they rely on
      if (col_cmd.valid && !(m_open[col_cmd.bank] && m_row[col_cmd.bank] == int'(col_cmd.row))) begin
        fail($sformatf(
             "column offer to bank %0d row %0d, bank open %0b row %0d",
             col_cmd.bank,
             col_cmd.row,
             m_open[col_cmd.bank],
             m_row[col_cmd.bank]
             ));
      end
      if (row_cmd.valid && row_cmd.kind == CMD_ACT && m_open[row_cmd.bank]) begin
        fail($sformatf("ACT offered to open bank %0d", row_cmd.bank));
      end
      if (row_cmd.valid && row_cmd.kind == CMD_PRE && !m_open[row_cmd.bank]) begin
        fail($sformatf("PRE offered to closed bank %0d", row_cmd.bank));
      end
      if (col_cmd.valid && row_cmd.valid && col_cmd.bank == row_cmd.bank) begin
        fail("column and row offers to one bank");
      end

      // Retire reports for the previous cycle's grants
      if (rd_retire_valid != exp_rd_retire
          || (exp_rd_retire && int'(rd_retire_src) != exp_rd_retire_src)) begin
        fail($sformatf(
             "read retire %0b src %0d, expected %0b src %0d",
             rd_retire_valid,
             rd_retire_src,
             exp_rd_retire,
             exp_rd_retire_src
             ));
      end
      if (wr_retire_valid != exp_wr_retire
          || (exp_wr_retire && int'(wr_retire_src) != exp_wr_retire_src)) begin
        fail($sformatf(
             "write retire %0b src %0d, expected %0b src %0d",
             wr_retire_valid,
             wr_retire_src,
             exp_wr_retire,
             exp_wr_retire_src
             ));
      end
      if (rd_retire_valid) out_rd--;
      if (wr_retire_valid) out_wr--;
      exp_rd_retire = 1'b0;
      exp_wr_retire = 1'b0;

      // Ready vectors from this cycle's state, one cycle ahead as the
      // tracker registers them, so they miss only this cycle's grants.
      // Bank state as of this cycle, seen one cycle late.
      for (int p = 0; p < 2; p++) begin
        for (int b = 0; b < NUM_BANKS; b++) begin
          ready_act[p][b] <= legal(CMD_ACT, b, 2 * int'(cyc + 2) + p);
          ready_pre[p][b] <= legal(CMD_PRE, b, 2 * int'(cyc + 2) + p);
          ready_rd[p][b]  <= legal(CMD_RD, b, 2 * int'(cyc + 2) + p);
          ready_wr[p][b]  <= legal(CMD_WR, b, 2 * int'(cyc + 2) + p);
        end
      end
      for (int b = 0; b < NUM_BANKS; b++) begin
        bank_open[b] <= m_open[b];
        bank_row[b]  <= row_t'(m_row[b]);
      end

      // Grants
      if (col_grant) begin
        col_granted_now = 1'b1;
        check_col_grant();
        apply_cmd(col_cmd.kind, int'(col_cmd.bank), int'(col_cmd.row),
                  2 * int'(cyc + 1) + col_phase);
      end
      if (row_grant) begin
        row_granted_now = 1'b1;
        last_row_kind   = row_cmd.kind;
        last_row_bank   = int'(row_cmd.bank);
        apply_cmd(row_cmd.kind, int'(row_cmd.bank), int'(row_cmd.row),
                  2 * int'(cyc + 1) + row_phase);
      end

      // Admission shown this cycle. Row requests belong to the row command
      // generator and must leave no trace here.
      if (adm_valid && adm.req.row) begin
        row_ignored++;
      end else if (adm_valid) begin
        record_admission();
      end

      // Merge data for RMW reads
      rmw_done_valid <= 1'b0;
      if (done_q.size() > 0 && done_q[0].due <= cyc) begin
        done_t d;
        d = done_q.pop_front();
        rmw_done_valid <= 1'b1;
        rmw_done_idx   <= rmw_idx_t'(d.idx);
        if (rmw_owner[d.idx] < 0) begin
          fail($sformatf("merge done for idle index %0d", d.idx));
        end else begin
          recs[rmw_owner[d.idx]].rmw_done_cyc = cyc;
        end
      end

      drive_admission();
      refuse_col <= ($urandom_range(99) < 32'(refuse_col_pct));
      refuse_row <= ($urandom_range(99) < 32'(refuse_row_pct));
      cyc <= cyc + 1;
    end
  end

  // Record the request the DUT saw this cycle
  task automatic record_admission();
    rec_t r;
    int   key;
    r.write        = adm.req.write;
    r.bank         = int'(adm.req.bank);
    r.row          = int'(adm.req.row_addr);
    r.col          = int'(adm.req.col);
    r.src          = int'(adm.src);
    r.slot         = adm.req.write ? int'(adm.req.slot) : int'(adm.req.slot[RB_SLOT_W-1:0]);
    r.word_en      = adm.req.word_en;
    r.partial      = adm.req.word_partial;
    r.probe        = adm.req.probe;
    r.adm_cyc      = cyc;
    r.issued       = 1'b0;
    r.rmw_rd       = 1'b0;
    r.rmw_idx      = -1;
    r.rmw_done_cyc = -1;
    r.grant_cyc    = -1;
    key            = block_key(r.bank, r.row, r.col);
    r.exp_ver      = adm_last_wr.exists(key) ? adm_last_wr[key] : -1;
    r.prev_wr      = r.exp_ver;
    recs.push_back(r);
    if (r.write) begin
      adm_last_wr[key]   = recs.size() - 1;
      wr_by_slot[r.slot] = recs.size() - 1;
      unissued_wr++;
    end else begin
      rd_by_slot[r.src*RB_SLOTS+r.slot] = recs.size() - 1;
      unissued_rd++;
    end
    bank_cnt[r.bank]++;
    src_cnt[r.src]++;
  endtask

  // Next admission, within the queue credits
  task automatic drive_admission();
    ask_t a;
    adm_t n;
    adm_valid <= 1'b0;
    if (ask_q.size() == 0) return;
    a = ask_q[0];
    if (a.row_req) begin
      void'(ask_q.pop_front());
      n                  = '0;
      n.src              = req_id_t'(a.src);
      n.req.write        = a.write;
      n.req.row          = 1'b1;
      n.req.bank         = bank_t'(a.bank);
      n.req.row_addr     = row_t'(a.row);
      n.req.slot         = wb_slot_t'($urandom);
      n.req.burst        = burst_t'($urandom);
      n.req.word_en      = '1;
      adm_valid <= 1'b1;
      adm       <= n;
      return;
    end
    if (a.write ? (out_wr >= WR_ENTRIES) : (out_rd >= RD_ENTRIES)) return;
    void'(ask_q.pop_front());
    n                  = '0;
    n.src              = req_id_t'(a.src);
    n.req.write        = a.write;
    n.req.bank         = bank_t'(a.bank);
    n.req.row_addr     = row_t'(a.row);
    n.req.col          = col_t'(a.col);
    n.req.word_en      = a.word_en;
    n.req.word_partial = a.partial;
    n.req.probe        = a.probe;
    n.req.burst        = burst_t'($urandom);
    if (a.write) begin
      int s;
      do begin
        s = a.src * WB_PORT_SLOTS + wr_slot_next[a.src];
        wr_slot_next[a.src] = (wr_slot_next[a.src] + 1) % WB_PORT_SLOTS;
      end while (wr_by_slot.exists(
          s
      ));
      n.req.slot = wb_slot_t'(s);
      out_wr++;
    end else begin
      int s;
      do begin
        s = rd_slot_next[a.src];
        rd_slot_next[a.src] = (rd_slot_next[a.src] + 1) % RB_SLOTS;
      end while (rd_by_slot.exists(
          a.src * RB_SLOTS + s
      ));
      n.req.slot = wb_slot_t'(s);
      out_rd++;
    end
    adm_valid <= 1'b1;
    adm       <= n;
  endtask

  // ===========================================================================
  // Request helpers
  // ===========================================================================
  function automatic ask_t mk(bit write, int bank, int row, int col, int src);
    ask_t a;
    a.write   = write;
    a.row_req = 1'b0;
    a.bank    = bank;
    a.row     = row;
    a.col     = col;
    a.src     = src;
    a.word_en = write ? 8'hff : 8'h00;
    a.partial = 8'h00;
    a.probe   = 1'b0;
    return a;
  endfunction

  // Random write strobes: full, some words unwritten, or partial words
  function automatic ask_t mk_write(int bank, int row, int col, int src, int partial_pct);
    ask_t a;
    a = mk(1'b1, bank, row, col, src);
    if (int'($urandom_range(99)) < partial_pct) begin
      a.partial = 8'($urandom_range(1, 255));
      a.word_en = a.partial | 8'($urandom);
    end else if ($urandom_range(3) == 0) begin
      a.word_en = 8'($urandom_range(1, 255));
    end
    return a;
  endfunction

  function automatic ask_t mk_random(int banks, int rows, int cols, int wr_pct, int partial_pct);
    int bank;
    int row;
    int col;
    int src;
    bank = $urandom_range(banks - 1);
    row  = $urandom_range(rows - 1);
    col  = $urandom_range(cols - 1);
    src  = $urandom_range(NUM_REQS - 1);
    if (int'($urandom_range(99)) < wr_pct) begin
      return mk_write(bank, row, col, src, partial_pct);
    end
    return mk(1'b0, bank, row, col, src);
  endfunction

  // Newest admitted request of one kind to one block
  task automatic find_rec(output int id, input bit write, input int bank, input int row,
                          input int col);
    id = -1;
    while (id < 0) begin
      for (int k = recs.size() - 1; k >= 0 && id < 0; k--) begin
        if (recs[k].write == write && recs[k].bank == bank && recs[k].row == row
            && recs[k].col == col) begin
          id = k;
        end
      end
      if (id < 0) @(posedge clk);
    end
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // Wait until every admitted request has issued and the queue is empty
  task automatic drain(int limit);
    longint start;
    // An admission driven at this edge is recorded at the next one
    wait_cycles(2);
    start = cyc;
    while (ask_q.size() != 0 || unissued_rd != 0 || unissued_wr != 0) begin
      if (cyc - start > limit) begin
        $fatal(1, "watchdog: %0d reads and %0d writes still waiting after %0d cycles (%0d asks)",
               unissued_rd, unissued_wr, limit, ask_q.size());
      end
      @(posedge clk);
    end
    wait_cycles(4);
  endtask

  task automatic finish_test(string name);
    drain(20000);
    if (out_rd != 0 || out_wr != 0) begin
      fail($sformatf("credits not returned: %0d read, %0d write", out_rd, out_wr));
    end
    for (int k = 0; k < RMW_SLOTS; k++) begin
      if (rmw_owner[k] >= 0) fail($sformatf("RMW index %0d still owned", k));
    end
    if (issued_total + dropped_total != recs.size()) begin
      fail($sformatf(
           "%0d of %0d requests issued, %0d dropped by reset",
           issued_total,
           recs.size(),
           dropped_total
           ));
    end
    $display("%s: %0d requests, %0d RMW reads, %0d cycles", name, recs.size(), rmw_total, cyc);
    if (errors != 0) begin
      $fatal(1, "%0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  endtask

  // Keep ask_q short while a generator runs
  task automatic feed(ask_t a);
    while (ask_q.size() >= 2) @(posedge clk);
    ask_q.push_back(a);
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================
  // Smoke test: random reads and writes, no refusals
  task automatic t_basic_rw();
    for (int k = 0; k < 400; k++) begin
      feed(mk_random(NUM_BANKS, 4, 32, 30, 0));
    end
  endtask

  // Everything at once: hazards on few blocks, partial writes, refusals and
  // short need pulses
  task automatic t_random_mix();
    refuse_col_pct = 20;
    refuse_row_pct = 20;
    fork
      begin
        for (int k = 0; k < 4000; k++) begin
          feed(mk_random(NUM_BANKS, 3, 4, 40, 30));
          if ($urandom_range(3) == 0) wait_cycles($urandom_range(4));
        end
      end
      begin
        for (int k = 0; k < 10; k++) begin
          int b;
          wait_cycles(400 + $urandom_range(200));
          b = $urandom_range(NUM_BANKS - 1);
          bank_need[b] <= 1'b1;
          wait_cycles(20 + $urandom_range(40));
          bank_need[b] <= 1'b0;
        end
      end
    join
  endtask

  // Write then read of one block: the read waits on the write by RAW, and
  // the write count stays far under the high watermark
  task automatic wait_read(int id, int bound, string what);
    longint start;
    start = cyc;
    while (id >= recs.size() || !recs[id].issued) begin
      if (cyc - start > 4 * bound) break;
      @(posedge clk);
    end
    if (id >= recs.size() || !recs[id].issued) begin
      fail($sformatf("%s: read not issued after %0d cycles", what, cyc - start));
    end else if (recs[id].grant_cyc - recs[id].adm_cyc > bound) begin
      fail($sformatf(
           "%s: read latency %0d, bound %0d", what, recs[id].grant_cyc - recs[id].adm_cyc, bound));
    end else begin
      $display("%s: read latency %0d cycles (bound %0d)", what,
               recs[id].grant_cyc - recs[id].adm_cyc, bound);
    end
  endtask

  task automatic t_wr_then_rd();
    int id;
    ask_q.push_back(mk(1'b1, 2, 10, 3, 0));
    ask_q.push_back(mk(1'b0, 2, 10, 3, 0));
    wait (recs.size() == 2);
    wait_read(1, WTR_IDLE_BOUND, "idle");
    drain(2000);

    // Same under a stream of reads from another source
    fork
      begin : load
        for (int k = 0; k < 3000; k++) begin
          feed(mk(1'b0, 8 + $urandom_range(7), $urandom_range(1), $urandom_range(31), 1));
        end
      end
      begin
        for (int k = 0; k < 5; k++) begin
          wait_cycles(300);
          ask_q.push_back(mk(1'b1, 3, 20 + k, k, 0));
          ask_q.push_back(mk(1'b0, 3, 20 + k, k, 0));
          find_rec(id, 1'b0, 3, 20 + k, k);
          wait_read(id, WTR_LOAD_BOUND, $sformatf("loaded %0d", k));
        end
      end
    join
  endtask

  // Hot page with one miss to another row of the same bank
  task automatic t_hot_page();
    int     miss;
    int     younger_hits;
    int     older;
    int     bound;
    longint stop;
    stop = -1;
    miss = -1;
    fork
      begin
        for (int k = 0; k < 1200; k++) begin
          while (out_rd > 24) @(posedge clk);
          feed(mk(1'b0, 0, 5, $urandom_range(31), $urandom_range(3)));
          if (k == 300) begin
            ask_q.push_back(mk(1'b0, 0, 9, 7, 2));
            find_rec(miss, 1'b0, 0, 9, 7);
          end
        end
      end
    join
    drain(20000);
    older = 0;
    for (int k = 0; k < miss; k++) begin
      if (recs[k].grant_cyc >= recs[miss].adm_cyc) older++;
    end
    younger_hits = 0;
    for (int k = miss + 1; k < recs.size(); k++) begin
      if (recs[k].grant_cyc < recs[miss].grant_cyc) younger_hits++;
    end
    bound = 4 * (older + int'(cfg.hit_cap) + PIPE_SLACK) + 100;
    $display(
        "hot page: miss latency %0d (bound %0d), %0d older waiting, %0d younger hits ahead (cap %0d)",
        recs[miss].grant_cyc - recs[miss].adm_cyc, bound, older, younger_hits, cfg.hit_cap);
    if (younger_hits > int'(cfg.hit_cap) + PIPE_SLACK) begin
      fail($sformatf("%0d younger hits served ahead of the miss, cap %0d", younger_hits, cfg.hit_cap
           ));
    end
    if (recs[miss].grant_cyc - recs[miss].adm_cyc > bound) begin
      fail("miss latency over its bound");
    end
  endtask

  // Full queues with the write drain between the watermarks
  task automatic t_full_queues();
    longint first_wr;
    int     rd_in_drain;
    int     resume_count;
    bit     resumed;
    refuse_col_pct = 100;
    refuse_row_pct = 100;
    for (int k = 0; k < WR_ENTRIES; k++) begin
      ask_q.push_back(mk_write(k % 8, $urandom_range(1), $urandom_range(31), $urandom_range(3), 0));
    end
    for (int k = 0; k < RD_ENTRIES; k++) begin
      ask_q.push_back(mk(1'b0, 8 + (k % 8), $urandom_range(1), $urandom_range(31), $urandom_range(3)
                      ));
    end
    wait (ask_q.size() == 0);
    wait_cycles(20);
    if (out_rd != RD_ENTRIES || out_wr != WR_ENTRIES) begin
      fail($sformatf("queues hold %0d reads and %0d writes", out_rd, out_wr));
    end
    refuse_col_pct = 0;
    refuse_row_pct = 0;
    wait_cycles(1);

    // From the first write on, reads wait until the low watermark
    first_wr     = -1;
    rd_in_drain  = 0;
    resumed      = 1'b0;
    resume_count = -1;
    while (!resumed && unissued_rd > 0) begin
      @(posedge clk);
      #1;
      if (col_granted_now && last_col_kind == CMD_WR && first_wr < 0) first_wr = cyc;
      if (col_granted_now && last_col_kind == CMD_RD && first_wr >= 0) begin
        if (unissued_wr > int'(cfg.wr_low)) begin
          rd_in_drain++;
        end else begin
          resumed      = 1'b1;
          resume_count = unissued_wr;
        end
      end
    end
    $display(
        "full queues: first write at %0d, %0d reads inside the drain, %0d writes left at resume",
        first_wr, rd_in_drain, resume_count);
    if (first_wr < 0) fail("no write drained from a full write queue");
    if (rd_in_drain > PIPE_SLACK) fail("reads served between the watermarks");
    if (resume_count > int'(cfg.wr_low) || resume_count < int'(cfg.wr_low) - PIPE_SLACK) begin
      fail($sformatf("drain stopped at %0d writes, low watermark %0d", resume_count, cfg.wr_low));
    end
    drain(20000);

    // Again with both directions spread over every bank
    refuse_col_pct = 100;
    refuse_row_pct = 100;
    for (int k = 0; k < RD_ENTRIES + WR_ENTRIES; k++) begin
      ask_q.push_back(mk_random(NUM_BANKS, 4, 32, 33, 20));
    end
    wait_cycles(200);
    refuse_col_pct = 10;
    refuse_row_pct = 10;
  endtask

  // Writes alone under the high watermark drain because no read is issuable
  task automatic t_write_only();
    for (int k = 0; k < 10; k++) begin
      ask_q.push_back(mk_write($urandom_range(NUM_BANKS - 1), 1, k, 0, 25));
    end
    drain(600);
  endtask

  // A bank needed elsewhere keeps serving its queued requests, opening again
  // for a miss, and is precharged and left closed once nothing is queued for
  // it. The refresh engine waits for that queue to drain, so a request held
  // off a needed bank would wait until the postponement cap.
  task automatic t_bank_need();
    longint need_at;
    longint last_at;
    longint pre_at;
    int     older;
    int     bound;
    int     others;
    int     id;
    for (int k = 0; k < 40; k++) begin
      ask_q.push_back(mk(1'b0, 3, 7, k % 32, 0));
    end
    wait (issued_total >= 5);
    fork
      begin
        for (int k = 0; k < 900; k++) begin
          feed(mk(1'b0, 4 + $urandom_range(3), $urandom_range(1), $urandom_range(31), 1));
        end
      end
      begin
        bank_need[3] <= 1'b1;
        @(posedge clk);
        need_at = cyc;
        others  = 0;

        // Hits to row 7 and a write miss to row 8, all served under the need
        ask_q.push_back(mk(1'b1, 3, 8, 0, 2));
        find_rec(id, 1'b1, 3, 8, 0);
        older = bank_cnt[3];
        bound = 4 * older + NEED_WR_BASE;
        last_at = -1;
        while (bank_cnt[3] != 0 && cyc - need_at < 4 * bound) begin
          @(posedge clk);
          #1;
          if (col_granted_now && recs[last_col_id].bank != 3) others++;
          if (col_granted_now && recs[last_col_id].bank == 3) last_at = cyc;
        end
        $display("bank need: %0d requests of the needed bank served %0d cycles after the need (bound %0d)",
                 older, (bank_cnt[3] == 0) ? last_at - need_at : -1, bound);
        if (bank_cnt[3] != 0) begin
          fail($sformatf("%0d requests of a needed bank held back", bank_cnt[3]));
        end else if (last_at - need_at > bound) begin
          fail("requests of a needed bank not served in time");
        end

        // Nothing queued: precharged, then no ACT while the need lasts
        pre_at = -1;
        repeat (BLOCK_PRE_BOUND + 100) begin
          @(posedge clk);
          #1;
          if (row_granted_now && last_row_kind == CMD_PRE && last_row_bank == 3 && pre_at < 0) begin
            pre_at = cyc;
          end
          if (row_granted_now && last_row_kind == CMD_ACT && last_row_bank == 3) begin
            fail("ACT to a needed bank with nothing queued for it");
          end
          if (col_granted_now && recs[last_col_id].bank != 3) others++;
        end
        $display("bank need: PRE %0d cycles after the last request (bound %0d), %0d other reads",
                 pre_at - last_at, BLOCK_PRE_BOUND, others);
        if (pre_at < 0 || pre_at - last_at > BLOCK_PRE_BOUND) begin
          fail("needed bank not precharged in time");
        end
        if (m_open[3]) fail("needed bank open with nothing queued for it");
        if (others == 0) fail("no progress on other banks during the need");

        // A request to the closed needed bank opens it, and it closes again
        ask_q.push_back(mk(1'b0, 3, 9, 4, 1));
        find_rec(id, 1'b0, 3, 9, 4);
        while (!recs[id].issued && cyc - recs[id].adm_cyc < 4 * NEED_WR_BASE) @(posedge clk);
        $display("bank need: read of the closed needed bank issued %0d cycles after admission (bound %0d)",
                 recs[id].issued ? recs[id].grant_cyc - recs[id].adm_cyc : -1, NEED_WR_BASE);
        if (!recs[id].issued || recs[id].grant_cyc - recs[id].adm_cyc > NEED_WR_BASE) begin
          fail("read of a closed needed bank not served in time");
        end
        wait_cycles(BLOCK_PRE_BOUND + 1);
        if (m_open[3]) fail("needed bank open after its last request");
        bank_need[3] <= 1'b0;
      end
    join
  endtask

  // A blocked bank with a continuous stream of read and write hits takes no
  // command after BLOCK_SLACK cycles and is precharged within
  // BLOCK_PRE_BOUND cycles, while other banks keep issuing
  task automatic t_bank_block();
    bit     stop;
    longint block_at;
    longint pre_at;
    int     hits_before;
    int     others;
    stop = 1'b0;
    fork
      begin
        while (!stop) begin
          while (out_rd > 40 || out_wr > 20) @(posedge clk);
          if (bank_block[3] || bank_cnt[3] > 24) begin
            feed(mk(1'b0, 8 + $urandom_range(7), 1, $urandom_range(31), 1));
          end else if ($urandom_range(3) == 0) begin
            feed(mk(1'b1, 3, 7, $urandom_range(31), $urandom_range(3)));
          end else if ($urandom_range(2) == 0) begin
            feed(mk(1'b0, 8 + $urandom_range(7), 1, $urandom_range(31), 1));
          end else begin
            feed(mk(1'b0, 3, 7, $urandom_range(31), $urandom_range(3)));
          end
        end
      end
      begin
        for (int round = 0; round < 4; round++) begin
          wait_cycles(300 + $urandom_range(100));
          hits_before = 0;
          for (int k = 0; k < recs.size(); k++) begin
            if (!recs[k].issued && recs[k].bank == 3 && recs[k].row == 7) hits_before++;
          end
          if (!m_open[3] || m_row[3] != 7 || hits_before == 0) begin
            fail($sformatf("bank 3 not streaming hits before the block (%0d queued)", hits_before));
          end
          bank_block[3] <= 1'b1;
          @(posedge clk);
          block_at = cyc;
          pre_at   = -1;
          others   = 0;
          repeat (200) begin
            @(posedge clk);
            #1;
            if (row_granted_now && last_row_kind == CMD_PRE && last_row_bank == 3 && pre_at < 0) begin
              pre_at = cyc;
            end
            if (cyc > block_at + BLOCK_SLACK) begin
              if (row_granted_now && last_row_kind == CMD_ACT && last_row_bank == 3) begin
                fail("ACT to a blocked bank");
              end
              if (col_granted_now && recs[last_col_id].bank == 3) begin
                fail("column command to a blocked bank");
              end
            end
            if (col_granted_now && recs[last_col_id].bank != 3) others++;
          end
          $display("bank block: %0d hits queued, PRE %0d cycles after the block (bound %0d), %0d other commands",
                   hits_before, pre_at - block_at, BLOCK_PRE_BOUND, others);
          if (pre_at < 0 || pre_at - block_at > BLOCK_PRE_BOUND) begin
            fail("blocked bank not precharged in time");
          end
          if (m_open[3]) fail("blocked bank open at the end of the block");
          if (others == 0) fail("no progress on other banks during the block");
          bank_block[3] <= 1'b0;
        end
        stop = 1'b1;
      end
    join
  endtask

  // Row requests among column traffic are left to the row path
  task automatic t_row_ignored();
    for (int k = 0; k < 1500; k++) begin
      ask_t a;
      a = mk_random(NUM_BANKS, 3, 8, 40, 20);
      if ($urandom_range(3) == 0) begin
        a.row_req = 1'b1;
        a.write   = $urandom_range(1);
      end
      feed(a);
    end
    drain(20000);
    $display("row ignored: %0d row requests shown", row_ignored);
    if (row_ignored < 200) fail("too few row requests shown");
  endtask

  // A lone write with no hazard under a read stream goes out once it is
  // older than the write age cap
  task automatic t_write_age();
    int id;
    fork
      begin
        for (int k = 0; k < 2000; k++) begin
          feed(mk(1'b0, 8 + $urandom_range(7), $urandom_range(1), $urandom_range(31), 1));
        end
      end
      begin
        wait_cycles(300);
        ask_q.push_back(mk(1'b1, 3, 4, 5, 0));
        find_rec(id, 1'b1, 3, 4, 5);
        while (!recs[id].issued && cyc - recs[id].adm_cyc < 1500) @(posedge clk);
        $display("write age: write latency %0d cycles (age cap %0d, bound %0d)",
                 recs[id].issued ? recs[id].grant_cyc - recs[id].adm_cyc : -1, cfg.wr_age_cap,
                 int'(cfg.wr_age_cap) + AGE_WR_SLACK);
        if (!recs[id].issued || recs[id].grant_cyc - recs[id].adm_cyc
            > int'(cfg.wr_age_cap) + AGE_WR_SLACK) begin
          fail("aged write not issued ahead of the watermarks");
        end
      end
    join
  endtask

  // A lone read under a stream of row-hit writes that holds the write count
  // above the low watermark goes out once it is older than the write age cap
  task automatic t_wr_stream_read();
    int id;
    int bound;
    int queued;
    bound = int'(cfg.wr_age_cap) + AGE_RD_SLACK;
    fork
      begin
        for (int k = 0; k < 4000; k++) begin
          feed(mk(1'b1, 2 * $urandom_range(7), 1, $urandom_range(31), k % 3));
        end
      end
      begin
        wait_cycles(800);
        if (unissued_wr <= int'(cfg.wr_low)) begin
          fail($sformatf("write stream holds %0d writes, low watermark %0d", unissued_wr, cfg.wr_low
               ));
        end
        ask_q.push_back(mk(1'b0, 3, 6, 9, 3));
        find_rec(id, 1'b0, 3, 6, 9);
        queued = unissued_wr;
        while (!recs[id].issued && cyc - recs[id].adm_cyc < 4 * bound) @(posedge clk);
        $display("write stream: read admitted at %0d with %0d writes queued, latency %0d cycles",
                 recs[id].adm_cyc, queued,
                 recs[id].issued ? recs[id].grant_cyc - recs[id].adm_cyc : -1);
        $display("write stream: age cap %0d, bound %0d", cfg.wr_age_cap, bound);
        if (!recs[id].issued) begin
          fail($sformatf(
               "read under the write stream still waiting after %0d cycles, bound %0d",
               cyc - recs[id].adm_cyc,
               bound
               ));
        end else if (recs[id].grant_cyc - recs[id].adm_cyc > bound) begin
          fail($sformatf(
               "read under the write stream waited %0d cycles, bound %0d",
               recs[id].grant_cyc - recs[id].adm_cyc,
               bound
               ));
        end
      end
    join
  endtask

  // A lone write miss to a bank held open by a stream of read hits goes out
  // once it is older than the write age cap
  task automatic t_hot_page_write();
    int id;
    int bound;
    bound = int'(cfg.wr_age_cap) + AGE_WR_SLACK;
    fork
      begin
        for (int k = 0; k < 3000; k++) begin
          while (out_rd > 24) @(posedge clk);
          feed(mk(1'b0, 0, 5, $urandom_range(31), $urandom_range(3)));
        end
      end
      begin
        wait_cycles(300);
        ask_q.push_back(mk(1'b1, 0, 9, 7, 2));
        find_rec(id, 1'b1, 0, 9, 7);
        while (!recs[id].issued && cyc - recs[id].adm_cyc < 4 * bound) @(posedge clk);
        $display("hot page write: write latency %0d cycles (age cap %0d, bound %0d)",
                 recs[id].issued ? recs[id].grant_cyc - recs[id].adm_cyc : -1, cfg.wr_age_cap,
                 bound);
        if (!recs[id].issued) begin
          fail($sformatf(
               "write miss under read hits still waiting after %0d cycles, bound %0d",
               cyc - recs[id].adm_cyc,
               bound
               ));
        end else if (recs[id].grant_cyc - recs[id].adm_cyc > bound) begin
          fail($sformatf(
               "write miss under read hits waited %0d cycles, bound %0d",
               recs[id].grant_cyc - recs[id].adm_cyc,
               bound
               ));
        end
      end
    join
  endtask

  // Partial writes mixed with reads and writes of the same blocks
  task automatic t_rmw_order();
    refuse_col_pct = 10;
    refuse_row_pct = 10;
    for (int k = 0; k < 2000; k++) begin
      int   kind;
      ask_t a;
      kind = $urandom_range(99);
      a = mk(
          1'b0,
          ($urandom_range(
              1
          ) == 0) ? 1 : 5,
          2 + $urandom_range(
              1
          ),
          $urandom_range(
              1
          ),
          $urandom_range(
              NUM_REQS - 1)
      );
      if (kind >= 40) begin
        a = mk_write(a.bank, a.row, a.col, a.src, (kind >= 70) ? 100 : 0);
      end
      feed(a);
      if ($urandom_range(2) == 0) wait_cycles($urandom_range(6));
    end
  endtask

  // Read hits spread over every bank, counting column grants per cycle in
  // the middle of the stream
  task automatic t_stream();
    int     grants;
    longint start;
    fork
      begin
        for (int k = 0; k < 3000; k++) begin
          feed(mk(1'b0, k % NUM_BANKS, 1, $urandom_range(31), $urandom_range(3)));
        end
      end
      begin
        wait_cycles(500);
        grants = 0;
        start  = cyc;
        repeat (1000) begin
          @(posedge clk);
          #1;
          if (col_granted_now) grants++;
        end
        $display("stream: %0d column grants in %0d cycles", grants, cyc - start);
        if (grants < 900) fail("read stream below 0.9 column commands per cycle");
      end
    join
  endtask

  // Bank order at row ends. Banks 0 and 4 (one VBA) hold row hits and a
  // miss each, banks 1 and 5 hold older row hits and no miss. The banks with
  // a miss are served first, so their precharge overlaps the hits of the
  // other pair. Once every entry is older than PASS_AGE, age order applies
  // again and the older pair goes first. Run without refusals, because a
  // refused offer lets a ready bank of the other pair go in its place.
  task automatic row_ends_round(bit aged, int row);
    int     first_hit;
    int     passed;
    int     last_hit_at;
    longint pre_at;
    longint last_other_at;
    bit     pair_done;

    // Open the four banks on the round's row
    for (int b = 0; b < 2; b++) begin
      ask_q.push_back(mk(1'b0, b, row, 31, 0));
      ask_q.push_back(mk(1'b0, b + 4, row, 31, 0));
    end
    drain(2000);

    refuse_col_pct = 100;
    wait_cycles(2);
    first_hit = recs.size();
    for (int k = 0; k < 8; k++) begin
      ask_q.push_back(mk(1'b0, (k % 2 == 0) ? 1 : 5, row, k, 1));
    end
    for (int k = 0; k < 8; k++) begin
      ask_q.push_back(mk(1'b0, (k % 2 == 0) ? 0 : 4, row, k, 0));
    end
    ask_q.push_back(mk(1'b0, 0, row + 1, 0, 0));
    ask_q.push_back(mk(1'b0, 4, row + 1, 0, 0));
    wait (ask_q.size() == 0);
    wait_cycles(aged ? PASS_AGE + 8 : 6);
    refuse_col_pct = refuse_default;

    // Grants of the two pairs' hits, and the first PRE of bank 0
    passed        = 0;
    pair_done     = 1'b0;
    pre_at        = -1;
    last_other_at = -1;
    last_hit_at   = -1;
    while (unissued_rd != 0) begin
      @(posedge clk);
      #1;
      if (row_granted_now && last_row_kind == CMD_PRE && last_row_bank == 0 && pre_at < 0) begin
        pre_at = cyc;
      end
      if (col_granted_now && last_col_id >= first_hit && recs[last_col_id].row == row) begin
        if (aged == (recs[last_col_id].src == 1)) begin
          last_hit_at = cyc;
        end else if (!pair_done) begin
          passed++;
        end
        if (recs[last_col_id].src == 1) last_other_at = cyc;
      end
      pair_done = 1'b1;
      for (int k = first_hit; k < first_hit + 16; k++) begin
        if (!recs[k].issued && (aged == (recs[k].src == 1))) pair_done = 1'b0;
      end
    end
    $display("row ends (%s): %0d hits of the other pair before the first pair's last hit, PRE of bank 0 at %0d, last hit of banks 1 and 5 at %0d",
             aged ? "aged" : "fresh", passed, pre_at, last_other_at);
    if (passed > PIPE_SLACK) begin
      fail($sformatf("%0d hits of the other pair went first, slack %0d", passed, PIPE_SLACK));
    end
    if (!aged && (pre_at < 0 || pre_at > last_other_at)) begin
      fail("precharge of the bank with a miss did not overlap the other pair's hits");
    end
  endtask

  task automatic t_row_ends();
    row_ends_round(1'b0, 10);
    row_ends_round(1'b1, 20);
    row_ends_round(1'b0, 30);
  endtask

  // Two sources stream whole 4 KB blocks, one VBA each, with the columns of
  // a block alternating between its two banks and the rows in turn. Each
  // source keeps at most DEPTH requests queued, as return space allows at
  // the ports. The column grants per cycle over a window after the warm-up
  // must reach 90% of one per cycle.
  task automatic t_stream_rows();
    localparam int WARMUP = 2000;
    localparam int WINDOW = 8000;
    int     depth;
    int     next_col [2];
    int     next_row [2];
    int     grants;
    int     turn;
    bit     stop;
    longint start;
    real    rate;
    depth = 20;
    void'($value$plusargs("DEPTH=%d", depth));
    stop = 1'b0;
    for (int s = 0; s < 2; s++) begin
      next_col[s] = 0;
      next_row[s] = 40;
    end
    fork
      begin
        turn = 0;
        while (!stop) begin
          int s;
          int queued;
          s = -1;
          for (int k = 0; k < 2 && s < 0; k++) begin
            queued = src_cnt[(turn + k) % 2];
            foreach (ask_q[q]) begin
              if (ask_q[q].src == (turn + k) % 2) queued++;
            end
            if (queued < depth) s = (turn + k) % 2;
          end
          if (s < 0) begin
            @(posedge clk);
          end else begin
            feed(mk(1'b0, s + 4 * (next_col[s] % 2), next_row[s], next_col[s] / 2, s));
            next_col[s]++;
            if (next_col[s] == 64) begin
              next_col[s] = 0;
              next_row[s]++;
            end
            turn = (s + 1) % 2;
          end
        end
      end
      begin
        wait_cycles(WARMUP);
        grants = 0;
        start  = cyc;
        repeat (WINDOW) begin
          @(posedge clk);
          #1;
          if (col_granted_now) grants++;
        end
        rate = real'(grants) / real'(cyc - start);
        $display("stream rows: %0d column grants in %0d cycles (%.3f per cycle), depth %0d", grants,
                 cyc - start, rate, depth);
        if (rate < 0.9) fail($sformatf("two row streams at %.3f column commands per cycle", rate));
        stop = 1'b1;
      end
    join
  endtask

  // Reset in mid-traffic. Requests in the queues are dropped, the DRAM keeps
  // its open rows, and a request is admitted in the first cycle after reset.
  task automatic core_reset(int cycles);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    for (int k = 0; k < recs.size(); k++) begin
      if (!recs[k].issued) begin
        recs[k].issued = 1'b1;
        dropped_total++;
      end
    end
    rd_by_slot.delete();
    wr_by_slot.delete();
    adm_last_wr = mem_ver;
    done_q.delete();
    for (int k = 0; k < RMW_SLOTS; k++) rmw_owner[k] = -1;
    for (int b = 0; b < NUM_BANKS; b++) bank_cnt[b] = 0;
    for (int s = 0; s < NUM_REQS; s++) src_cnt[s] = 0;
    out_rd        = 0;
    out_wr        = 0;
    unissued_rd   = 0;
    unissued_wr   = 0;
    exp_rd_retire = 1'b0;
    exp_wr_retire = 1'b0;
    adm_valid      <= 1'b0;
    bank_need      <= '0;
    bank_block     <= '0;
    rmw_done_valid <= 1'b0;
    ask_q.delete();
    ask_q.push_back(mk(1'b0, 6, 1, 1, 1));
    drive_admission();
    rst_n <= 1'b1;
  endtask

  task automatic t_reset_mid();
    refuse_col_pct = 15;
    refuse_row_pct = 15;
    for (int round = 0; round < 3; round++) begin
      for (int k = 0; k < 600; k++) begin
        feed(mk_random(NUM_BANKS, 3, 4, 40, 30));
      end
      core_reset(1 + $urandom_range(3));
      #1;
      if (col_cmd.valid || row_cmd.valid || bank_pending != '0) begin
        fail("offers or pending banks left after reset");
      end
    end
  endtask

  // Drift round on the maintenance row of banks 11 and 15 while a client
  // stream reads other rows of the same banks, in the order of a round after
  // a read: probe writes and probe reads admitted back to back, and the
  // read-backs READBACK_DELAY cycles after the probe reads have issued. The
  // maintenance row must be activated once in each bank, a client row may
  // be broken once per bank, and the four probe writes must issue in four
  // consecutive cycles.
  localparam int MAINT_ROW_ADDR = (1 << ROW_W) - 1;
  localparam int MAINT_BANK_A = 11;
  localparam int MAINT_BANK_B = 15;
  localparam int CLIENT_ROW = 100;
  localparam int READBACK_DELAY = 30;

  int act_rows[NUM_BANKS][$];

  always @(posedge clk) begin
    if (rst_n && row_grant && row_cmd.kind == CMD_ACT) begin
      act_rows[row_cmd.bank].push_back(int'(row_cmd.row));
    end
  end

  function automatic ask_t mk_maint(bit write, int set, int col);
    ask_t a;
    a = mk(write, (set % 2 == 1) ? MAINT_BANK_A : MAINT_BANK_B, MAINT_ROW_ADDR, col, MAINT_SRC);
    a.probe = (col == 0);
    return a;
  endfunction

  task automatic wait_issued(int first, int count);
    longint start;
    start = cyc;
    while (recs.size() < first + count) @(posedge clk);
    for (int k = first; k < first + count; k++) begin
      while (!recs[k].issued) begin
        if (cyc - start > 4000) $fatal(1, "watchdog: maintenance access %0d not issued", k);
        @(posedge clk);
      end
    end
  endtask

  task automatic t_maint_round();
    int     round_first;
    int     readback_first;
    int     write_ids[4];
    int     maint_acts;
    int     reopened;
    longint write_low;
    longint write_high;
    fork
      begin
        for (int k = 0; k < 1600; k++) begin
          while (out_rd > 24) @(posedge clk);
          feed(mk(1'b0, (k % 2 == 0) ? MAINT_BANK_A : MAINT_BANK_B, CLIENT_ROW + k / 64,
                  (k / 2) % 32, 1));
        end
      end
      begin
        wait_cycles(600);
        round_first = recs.size() + ask_q.size();
        for (int set = 1; set <= 4; set++) ask_q.push_back(mk_maint(1'b1, set, 15 + set));
        for (int set = 1; set <= 4; set++) ask_q.push_back(mk_maint(1'b0, set, 0));
        wait_issued(round_first + 4, 4);
        wait_cycles(READBACK_DELAY);
        readback_first = recs.size() + ask_q.size();
        for (int set = 1; set <= 4; set++) ask_q.push_back(mk_maint(1'b0, set, 15 + set));
        wait_issued(readback_first, 4);
      end
    join
    drain(20000);

    // Probe writes in one run
    for (int set = 1; set <= 4; set++) begin
      find_rec(write_ids[set-1], 1'b1, (set % 2 == 1) ? MAINT_BANK_A : MAINT_BANK_B, MAINT_ROW_ADDR,
               15 + set);
    end
    write_low  = recs[write_ids[0]].grant_cyc;
    write_high = recs[write_ids[0]].grant_cyc;
    foreach (write_ids[k]) begin
      if (recs[write_ids[k]].grant_cyc < write_low) write_low = recs[write_ids[k]].grant_cyc;
      if (recs[write_ids[k]].grant_cyc > write_high) write_high = recs[write_ids[k]].grant_cyc;
    end

    // Activates of the maintenance row, and client rows opened again after
    // they were left for another row
    maint_acts = 0;
    reopened   = 0;
    foreach (act_rows[b]) begin
      string rows;
      rows = "";
      foreach (act_rows[b][k]) begin
        if (act_rows[b][k] == MAINT_ROW_ADDR) begin
          maint_acts++;
        end else begin
          for (int j = 0; j < k; j++) begin
            if (act_rows[b][j] == act_rows[b][k]) begin
              reopened++;
              break;
            end
          end
        end
        if (b == MAINT_BANK_A || b == MAINT_BANK_B) rows = {rows, $sformatf(" %0d", act_rows[b][k])};
      end
      if (b == MAINT_BANK_A || b == MAINT_BANK_B) $display("bank %0d activates:%s", b, rows);
    end
    $display("maint_round: %0d activates of the maintenance row, %0d client rows opened again, probe writes granted over %0d cycles",
             maint_acts, reopened, write_high - write_low + 1);
    if (maint_acts != 2) fail($sformatf("maintenance row activated %0d times in two banks",
                                        maint_acts));
    if (reopened > 2) fail($sformatf("%0d client rows opened again, at most one per bank",
                                     reopened));
    $display("probe writes granted in cycles %0d %0d %0d %0d", recs[write_ids[0]].grant_cyc,
             recs[write_ids[1]].grant_cyc, recs[write_ids[2]].grant_cyc, recs[write_ids[3]].grant_cyc);

    // Refused grants can split the run, so it is judged only without them
    if (refuse_default == 0 && write_high - write_low != 3) begin
      fail($sformatf("probe writes granted over %0d cycles, expected 4", write_high - write_low + 1));
    end
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    string test;
    int    value;
    if (!$value$plusargs("TEST=%s", test)) test = "basic_rw";

    refuse_default = 0;
    cfg.wr_high    = 6'd24;
    cfg.wr_low     = 6'd8;
    cfg.wr_age_cap = 12'd1024;
    cfg.hit_cap    = 6'd16;
    if ($value$plusargs("HIT_CAP=%d", value)) cfg.hit_cap = HITCAP_W'(value);
    if ($value$plusargs("WR_HIGH=%d", value)) cfg.wr_high = WMARK_W'(value);
    if ($value$plusargs("WR_LOW=%d", value)) cfg.wr_low = WMARK_W'(value);
    if ($value$plusargs("WR_AGE_CAP=%d", value)) cfg.wr_age_cap = AGE_W'(value);
    if ($value$plusargs("REFUSE=%d", value)) begin
      refuse_default = value;
    end

    model_reset();
    for (int k = 0; k < RMW_SLOTS; k++) begin
      rmw_owner[k]    = -1;
      rmw_free_cyc[k] = -1000;
    end
    for (int b = 0; b < NUM_BANKS; b++) bank_cnt[b] = 0;
    for (int s = 0; s < NUM_REQS; s++) begin
      src_cnt[s]      = 0;
      rd_slot_next[s] = 0;
      wr_slot_next[s] = 0;
    end
    cyc            = 0;
    errors         = 0;
    out_rd         = 0;
    out_wr         = 0;
    unissued_rd    = 0;
    unissued_wr    = 0;
    issued_total   = 0;
    dropped_total  = 0;
    rmw_total      = 0;
    row_ignored    = 0;
    refuse_col_pct = refuse_default;
    refuse_row_pct = refuse_default;
    exp_rd_retire  = 1'b0;
    exp_wr_retire  = 1'b0;
    last_col_id    = 0;

    rst_n          = 1'b0;
    adm_valid      = 1'b0;
    adm            = '0;
    bank_need      = '0;
    bank_block     = '0;
    bank_open      = '0;
    bank_row       = '0;
    ready_act      = '0;
    ready_pre      = '0;
    ready_rd       = '0;
    ready_wr       = '0;
    refuse_col     = 1'b0;
    refuse_row     = 1'b0;
    rmw_done_valid = 1'b0;
    rmw_done_idx   = '0;
    wait_cycles(5);
    rst_n <= 1'b1;
    wait_cycles(2);

    case (test)
      "basic_rw":       t_basic_rw();
      "random_mix":     t_random_mix();
      "wr_then_rd":     t_wr_then_rd();
      "hot_page":       t_hot_page();
      "full_queues":    t_full_queues();
      "write_only":     t_write_only();
      "bank_need":      t_bank_need();
      "bank_block":     t_bank_block();
      "row_ignored":    t_row_ignored();
      "rmw_order":      t_rmw_order();
      "reset_mid":      t_reset_mid();
      "stream":         t_stream();
      "write_age":      t_write_age();
      "wr_stream_read": t_wr_stream_read();
      "hot_page_write": t_hot_page_write();
      "row_ends":       t_row_ends();
      "stream_rows":    t_stream_rows();
      "maint_round":    t_maint_round();
      default:          $fatal(1, "unknown test %s", test);
    endcase
    finish_test(test);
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
