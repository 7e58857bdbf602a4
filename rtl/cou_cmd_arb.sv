// =============================================================================
// cou_cmd_arb.sv : command arbiter, phase packing and reset recovery
// =============================================================================

module cou_cmd_arb
  import cou_pkg::*;
  import cou_timing_pkg::*;
#(
    // Assert that no offer reaches a bank owned by the other path. Off in a
    // unit testbench that offers every bank to both paths.
    parameter bit OFFER_CHECK = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Column path offers
    input  col_cmd_t i_col_cmd,
    output logic     o_col_grant,
    input  row_cmd_t i_row_cmd,
    output logic     o_row_grant,
    input  logic     i_col_work,

    // Row path offers
    input  row_cmd_t i_rg_act_cmd,
    output logic     o_rg_act_grant,
    input  col_cmd_t i_rg_col_cmd,
    output logic     o_rg_col_grant,
    input  logic     i_rg_col_first,
    input  logic     i_rg_seq_active,

    // Refresh and mode register offers
    input  ref_cmd_t i_ref_cmd,
    output logic     o_ref_grant,
    input  row_cmd_t i_mrs_cmd,
    output logic     o_mrs_grant,

    // Registered legality and bank state of the timing tracker
    input legal_t                 i_legal,
    input logic   [NUM_BANKS-1:0] i_bank_open,
    input logic   [NUM_BANKS-1:0] i_bank_row_path,

    // Column commands held per phase for the data cycle of a PHY commit,
    // next cycle
    input logic [NUM_PHASES-1:0] i_hold_rd_next,
    input logic [NUM_PHASES-1:0] i_hold_wr_next,

    // Commands granted this cycle, one per phase, with the issuing path
    output issued_cmd_t [NUM_PHASES-1:0] o_issued,
    output logic        [NUM_PHASES-1:0] o_issued_row_path,

    // Data path tags
    output logic  o_rd_issue_valid,
    output rtag_t o_rd_issue_tag,
    output logic  o_wr_issue_valid,
    output logic  o_wr_issue_phase,
    output wtag_t o_wr_issue_tag,

    // Recovery after reset
    output logic o_recovered,
    input  logic i_swept,
    output logic o_ready
);

  // ===========================================================================
  // States and sizes
  // ===========================================================================
  localparam int RECOVERY_W = $clog2(RECOVERY_CYCLES);

  // Column slot sharing between row sequences. The column path owns the slot
  // for up to COL_WINDOW cycles after each sequence while it has work, and a
  // waiting first column lets the column path fill slots for ROW_FILL cycles
  // before it holds it. WORK_GRACE covers tRCDRD after a column-path ACT.
  localparam int COL_WINDOW = 64;
  localparam int ROW_FILL = 16;
  localparam int WORK_GRACE = 16;
  localparam int WINDOW_W = $clog2(COL_WINDOW);
  localparam int FILL_W = $clog2(ROW_FILL + 1);
  localparam int GRACE_W = $clog2(WORK_GRACE + 1);

  // Check entries
  localparam int NUM_COL_CHK = 2;
  localparam int NUM_ROW_CHK = 4;
  localparam int COL_CHK_COL = 0;
  localparam int COL_CHK_RG = 1;
  localparam int ROW_CHK_REF = 0;
  localparam int ROW_CHK_RG = 1;
  localparam int ROW_CHK_COL = 2;
  localparam int ROW_CHK_MISC = 3;

  // Row-class candidates in priority order
  localparam int NUM_ROW_CAND = 5;
  localparam int CAND_REF_FORCED = 0;
  localparam int CAND_RG_ACT = 1;
  localparam int CAND_COL = 2;
  localparam int CAND_REF = 3;
  localparam int CAND_MISC = 4;

  typedef logic [RECOVERY_W-1:0] recovery_count_t;
  typedef logic [NUM_ROW_CAND-1:0] cand_vec_t;

  typedef enum logic [1:0] {
    ARB_RECOVER = 2'd0,
    ARB_PREA    = 2'd1,
    ARB_RUN     = 2'd2
  } arb_state_e;

  localparam issued_cmd_t IDLE_CMD = '{valid: 1'b0, kind: CMD_NOP, default: '0};

  // ===========================================================================
  // Signals
  // ===========================================================================
  arb_state_e                                         state_r;
  arb_state_e                                         state_nxt;
  recovery_count_t                                    recovery_count_r;
  recovery_count_t                                    recovery_count_nxt;
  logic                                               run;

  // Column slot
  logic                                               turn_col_r;
  logic                                               turn_col_nxt;
  logic            [    WINDOW_W-1:0]                 window_r;
  logic            [    WINDOW_W-1:0]                 window_nxt;
  logic            [      FILL_W-1:0]                 fill_r;
  logic            [      FILL_W-1:0]                 fill_nxt;
  logic            [     GRACE_W-1:0]                 grace_r;
  logic            [     GRACE_W-1:0]                 grace_nxt;
  logic                                               col_busy;
  logic                                               col_window;
  logic                                               col_offer;
  logic                                               rg_offer;
  logic                                               rg_first;
  logic                                               rg_next;
  logic                                               col_pass;
  logic                                               rg_pass;
  logic                                               col_allowed;
  logic                                               rg_allowed;
  logic                                               col_path_go;
  logic                                               rg_col_go;
  logic                                               col_go;
  logic                                               col_phase;
  col_cmd_t                                           col_sel;
  logic                                               col_read;

  // Row class
  cand_vec_t                                          cand_valid;
  cmd_e            [NUM_ROW_CAND-1:0]                 cand_kind;
  bank_t           [NUM_ROW_CAND-1:0]                 cand_bank;
  row_t            [NUM_ROW_CAND-1:0]                 cand_row;
  logic            [NUM_ROW_CAND-1:0][NUM_PHASES-1:0] cand_ok;
  logic            [NUM_ROW_CAND-1:0]                 cand_phase;
  cand_vec_t                                          cand_go;
  cand_vec_t                                          cand_win;
  logic                                               row_go;
  logic                                               row_phase;
  cmd_e                                               row_kind;
  bank_t                                              row_bank;
  row_t                                               row_addr;
  logic                                               row_rg;

  // Exact check, one entry per candidate
  cmd_e            [ NUM_COL_CHK-1:0]                 chk_col_kind;
  bank_t           [ NUM_COL_CHK-1:0]                 chk_col_bank;
  logic            [ NUM_COL_CHK-1:0]                 chk_col_row_path;
  cmd_e            [ NUM_ROW_CHK-1:0]                 chk_row_kind;
  bank_t           [ NUM_ROW_CHK-1:0]                 chk_row_bank;
  logic            [ NUM_ROW_CHK-1:0]                 chk_row_row_path;
  logic            [ NUM_COL_CHK-1:0][NUM_PHASES-1:0] chk_col_ok;
  logic            [ NUM_ROW_CHK-1:0][NUM_PHASES-1:0] chk_row_ok;

  assign run = (state_r == ARB_RUN);

  // ===========================================================================
  // Column candidates
  // ===========================================================================
  assign col_offer = run && i_col_cmd.valid && is_col_kind(i_col_cmd.kind);
  assign rg_offer = run && i_rg_col_cmd.valid && is_col_kind(i_rg_col_cmd.kind);
  assign rg_first = rg_offer && i_rg_col_first && !i_rg_seq_active;
  assign rg_next = rg_offer && i_rg_seq_active;

  assign chk_col_kind[COL_CHK_COL] = col_offer ? i_col_cmd.kind : CMD_NOP;
  assign chk_col_bank[COL_CHK_COL] = i_col_cmd.bank;
  assign chk_col_row_path[COL_CHK_COL] = 1'b0;
  assign chk_col_kind[COL_CHK_RG] = rg_offer ? i_rg_col_cmd.kind : CMD_NOP;
  assign chk_col_bank[COL_CHK_RG] = i_rg_col_cmd.bank;
  assign chk_col_row_path[COL_CHK_RG] = 1'b1;

  // Commit hold, registered here from the drift tracker's next value
  logic [NUM_PHASES-1:0] hold_rd_r;
  logic [NUM_PHASES-1:0] hold_wr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_rd_r <= '0;
      hold_wr_r <= '0;
    end else begin
      hold_rd_r <= i_hold_rd_next;
      hold_wr_r <= i_hold_wr_next;
    end
  end

  logic [NUM_COL_CHK-1:0][NUM_PHASES-1:0] col_ok;

  logic col_offer_read;
  logic rg_offer_read;

  assign col_offer_read = (i_col_cmd.kind == CMD_RD) || (i_col_cmd.kind == CMD_RDA);
  assign rg_offer_read = (i_rg_col_cmd.kind == CMD_RD) || (i_rg_col_cmd.kind == CMD_RDA);
  assign col_ok[COL_CHK_COL] = chk_col_ok[COL_CHK_COL] & ~(col_offer_read ? hold_rd_r : hold_wr_r);
  assign col_ok[COL_CHK_RG] = chk_col_ok[COL_CHK_RG] & ~(rg_offer_read ? hold_rd_r : hold_wr_r);

  assign col_pass = col_offer && (|col_ok[COL_CHK_COL]);
  assign rg_pass = rg_offer && (|col_ok[COL_CHK_RG]);

  // ===========================================================================
  // Column slot
  // ===========================================================================
  // A running sequence owns the slot. Between sequences the column path
  // keeps it through its window, and otherwise a first column that passes
  // goes ahead. The column path fills the slots of a first column that does
  // not pass yet, for ROW_FILL cycles at most, so it cannot push the first
  // column back for ever by tCCDL or a bus turnaround.
  // Queued work with no offer counts too. A write behind a row read stream
  // is not ready, and shows no offer, until the stream pauses for tRTW and
  // the data bus, so a window that counted offers alone would close at once.
  assign col_busy = i_col_cmd.valid || i_row_cmd.valid || i_col_work || (grace_r != '0);
  assign col_window = turn_col_r && col_busy;

  assign rg_allowed = i_rg_seq_active ? rg_next : (rg_first && !col_window);
  assign col_allowed = !i_rg_seq_active
                    && (col_window || !rg_first || (!rg_pass && (fill_r < FILL_W'(ROW_FILL))));

  assign rg_col_go = rg_allowed && rg_pass;
  assign col_path_go = col_allowed && col_pass && !rg_col_go;
  assign col_go = rg_col_go || col_path_go;
  assign col_sel = rg_col_go ? i_rg_col_cmd : i_col_cmd;

  // Each check is monotone in phase, so the column command takes the
  // earliest phase it passes
  assign col_phase = rg_col_go ? !col_ok[COL_CHK_RG][0] : !col_ok[COL_CHK_COL][0];
  assign col_read = (col_sel.kind == CMD_RD) || (col_sel.kind == CMD_RDA);

  // The valid bit of the selected offer is implied by col_go
  logic unused_sel_valid;
  assign unused_sel_valid = col_sel.valid;

  always_comb begin
    turn_col_nxt = turn_col_r;
    window_nxt   = window_r;
    if (i_rg_seq_active) begin
      turn_col_nxt = 1'b1;
      window_nxt   = '0;
    end else if (turn_col_r) begin
      if (!col_busy || (window_r == WINDOW_W'(COL_WINDOW - 1))) begin
        turn_col_nxt = 1'b0;
      end
      window_nxt = window_r + WINDOW_W'(1);
    end

    fill_nxt = '0;
    if (rg_first && !col_window && !rg_pass) begin
      fill_nxt = (fill_r == FILL_W'(ROW_FILL)) ? fill_r : fill_r + FILL_W'(1);
    end

    grace_nxt = (grace_r != '0) ? grace_r - GRACE_W'(1) : '0;
    if (o_row_grant && (i_row_cmd.kind == CMD_ACT)) begin
      grace_nxt = GRACE_W'(WORK_GRACE);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      turn_col_r <= 1'b0;
      window_r   <= '0;
      fill_r     <= '0;
      grace_r    <= '0;
    end else begin
      turn_col_r <= turn_col_nxt;
      window_r   <= window_nxt;
      fill_r     <= fill_nxt;
      grace_r    <= grace_nxt;
    end
  end

  // ===========================================================================
  // Row-class candidates
  // ===========================================================================
  // During recovery the only row-class candidate is the arbiter's own PREA.
  always_comb begin
    cand_valid = '0;
    cand_kind = {NUM_ROW_CAND{CMD_NOP}};
    cand_bank = '0;
    cand_row = '0;

    cand_valid[CAND_REF_FORCED] = run && i_ref_cmd.valid && i_ref_cmd.forced;
    cand_kind[CAND_REF_FORCED] = CMD_REFPB;
    cand_bank[CAND_REF_FORCED] = i_ref_cmd.bank;

    cand_valid[CAND_RG_ACT] = run && i_rg_act_cmd.valid && (i_rg_act_cmd.kind == CMD_ACT);
    cand_kind[CAND_RG_ACT] = CMD_ACT;
    cand_bank[CAND_RG_ACT] = i_rg_act_cmd.bank;
    cand_row[CAND_RG_ACT] = i_rg_act_cmd.row;

    cand_valid[CAND_COL]        = run && i_row_cmd.valid
                               && ((i_row_cmd.kind == CMD_ACT) || (i_row_cmd.kind == CMD_PRE));
    cand_kind[CAND_COL] = i_row_cmd.kind;
    cand_bank[CAND_COL] = i_row_cmd.bank;
    cand_row[CAND_COL] = i_row_cmd.row;

    cand_valid[CAND_REF] = run && i_ref_cmd.valid && !i_ref_cmd.forced;
    cand_kind[CAND_REF] = CMD_REFPB;
    cand_bank[CAND_REF] = i_ref_cmd.bank;

    if (state_r == ARB_PREA) begin
      cand_valid[CAND_MISC] = 1'b1;
      cand_kind[CAND_MISC]  = CMD_PREA;
    end else begin
      cand_valid[CAND_MISC] = run && i_mrs_cmd.valid && (i_mrs_cmd.kind == CMD_MRS);
      cand_kind[CAND_MISC]  = CMD_MRS;
      cand_bank[CAND_MISC]  = i_mrs_cmd.bank;
      cand_row[CAND_MISC]   = i_mrs_cmd.row;
    end
  end

  assign chk_row_kind[ROW_CHK_REF] = i_ref_cmd.valid && run ? CMD_REFPB : CMD_NOP;
  assign chk_row_bank[ROW_CHK_REF] = i_ref_cmd.bank;
  assign chk_row_row_path[ROW_CHK_REF] = 1'b0;
  assign chk_row_kind[ROW_CHK_RG] = cand_valid[CAND_RG_ACT] ? CMD_ACT : CMD_NOP;
  assign chk_row_bank[ROW_CHK_RG] = i_rg_act_cmd.bank;
  assign chk_row_row_path[ROW_CHK_RG] = 1'b1;
  assign chk_row_kind[ROW_CHK_COL] = cand_valid[CAND_COL] ? i_row_cmd.kind : CMD_NOP;
  assign chk_row_bank[ROW_CHK_COL] = i_row_cmd.bank;
  assign chk_row_row_path[ROW_CHK_COL] = 1'b0;
  assign chk_row_kind[ROW_CHK_MISC] = cand_valid[CAND_MISC] ? cand_kind[CAND_MISC] : CMD_NOP;
  assign chk_row_bank[ROW_CHK_MISC] = cand_bank[CAND_MISC];
  assign chk_row_row_path[ROW_CHK_MISC] = 1'b0;

  assign cand_ok[CAND_REF_FORCED] = chk_row_ok[ROW_CHK_REF];
  assign cand_ok[CAND_RG_ACT] = chk_row_ok[ROW_CHK_RG];
  assign cand_ok[CAND_COL] = chk_row_ok[ROW_CHK_COL];
  assign cand_ok[CAND_REF] = chk_row_ok[ROW_CHK_REF];
  assign cand_ok[CAND_MISC] = chk_row_ok[ROW_CHK_MISC];

  // ===========================================================================
  // Exact check
  // ===========================================================================
  cou_timing_check #(
      .NUM_COL_CHK(NUM_COL_CHK),
      .NUM_ROW_CHK(NUM_ROW_CHK)
  ) u_check (
      .i_legal           (i_legal),
      .i_bank_row_path   (i_bank_row_path),
      .i_chk_col_kind    (chk_col_kind),
      .i_chk_col_bank    (chk_col_bank),
      .i_chk_col_row_path(chk_col_row_path),
      .i_chk_row_kind    (chk_row_kind),
      .i_chk_row_bank    (chk_row_bank),
      .i_chk_row_row_path(chk_row_row_path),
      .o_chk_col_ok      (chk_col_ok),
      .o_chk_row_ok      (chk_row_ok)
  );

  // ===========================================================================
  // Row-class pick and phase
  // ===========================================================================
  // The row-class command takes the phase the column command leaves, or its
  // earliest passing phase. One to the column's bank, or a PREA or MRS, waits
  // for a cycle without a column command. A candidate that fails its check
  // lets the next one go, so a row-path ACT waiting on a precharge never
  // holds back the column path's PRE.
  always_comb begin
    for (int k = 0; k < NUM_ROW_CAND; k++) begin
      logic blocked;
      blocked = col_go && ((cand_bank[k] == col_sel.bank)
                           || (cand_kind[k] == CMD_PREA) || (cand_kind[k] == CMD_MRS));
      cand_phase[k] = col_go ? !col_phase : !cand_ok[k][0];
      cand_go[k] = cand_valid[k] && !blocked && cand_ok[k][cand_phase[k]];
    end
    cand_win = cand_go & ~(cand_go - NUM_ROW_CAND'(1));
  end

  always_comb begin
    row_go    = |cand_win;
    row_phase = 1'b0;
    row_kind  = CMD_NOP;
    row_bank  = '0;
    row_addr  = '0;
    for (int k = 0; k < NUM_ROW_CAND; k++) begin
      if (cand_win[k]) begin
        row_phase = cand_phase[k];
        row_kind  = cand_kind[k];
        row_bank  = cand_bank[k];
        row_addr  = cand_row[k];
      end
    end
  end

  assign row_rg = cand_win[CAND_RG_ACT];

  // ===========================================================================
  // Issue
  // ===========================================================================
  always_comb begin
    for (int p = 0; p < NUM_PHASES; p++) begin
      o_issued[p] = IDLE_CMD;
      o_issued_row_path[p] = 1'b0;
      if (col_go && (col_phase == 1'(p))) begin
        o_issued[p].valid = 1'b1;
        o_issued[p].kind = col_sel.kind;
        o_issued[p].bank = col_sel.bank;
        o_issued[p].row = col_sel.row;
        o_issued[p].col = col_sel.col;
        o_issued[p].probe = col_sel.probe;
        o_issued_row_path[p] = rg_col_go;
      end else if (row_go && (row_phase == 1'(p))) begin
        o_issued[p].valid = 1'b1;
        o_issued[p].kind = row_kind;
        o_issued[p].bank = row_bank;
        o_issued[p].row = row_addr;
        o_issued_row_path[p] = row_rg;
      end
    end
  end

  // ===========================================================================
  // Grants and data path tags
  // ===========================================================================
  assign o_col_grant      = col_path_go;
  assign o_rg_col_grant   = rg_col_go;
  assign o_row_grant      = cand_win[CAND_COL];
  assign o_rg_act_grant   = cand_win[CAND_RG_ACT];
  assign o_ref_grant      = cand_win[CAND_REF_FORCED] || cand_win[CAND_REF];
  assign o_mrs_grant      = cand_win[CAND_MISC] && run;

  assign o_rd_issue_valid = col_go && col_read;
  assign o_rd_issue_tag   = col_sel.rtag;
  assign o_wr_issue_valid = col_go && !col_read;
  assign o_wr_issue_phase = col_phase;
  assign o_wr_issue_tag   = col_sel.wtag;

  // ===========================================================================
  // Recovery after reset
  // ===========================================================================
  always_comb begin
    state_nxt          = state_r;
    recovery_count_nxt = recovery_count_r;

    unique case (state_r)
      ARB_RECOVER: begin
        if (recovery_count_r == '0) begin
          state_nxt = ARB_PREA;
        end else begin
          recovery_count_nxt = recovery_count_r - 1'b1;
        end
      end
      ARB_PREA: begin
        if (row_go) begin
          state_nxt = ARB_RUN;
        end
      end
      default: begin
        state_nxt = ARB_RUN;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r          <= ARB_RECOVER;
      recovery_count_r <= recovery_count_t'(RECOVERY_CYCLES - 1);
    end else begin
      state_r          <= state_nxt;
      recovery_count_r <= recovery_count_nxt;
    end
  end

  assign o_recovered = run;
  assign o_ready     = run && i_swept;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [NUM_PHASES-1:0] issued_row;
  logic [NUM_PHASES-1:0] issued_col;
  logic                  issued_any;

  always_comb begin
    for (int p = 0; p < NUM_PHASES; p++) begin
      issued_row[p] = o_issued[p].valid && is_row_kind(o_issued[p].kind);
      issued_col[p] = o_issued[p].valid && is_col_kind(o_issued[p].kind);
    end
  end

  assign issued_any = o_issued[0].valid || o_issued[1].valid;

  // Phase packing
  a_one_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(&issued_row));
  a_one_col :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(&issued_col));
  a_no_same_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (|issued_row && |issued_col) |-> (o_issued[0].bank != o_issued[1].bank));
  a_no_prea_mrs_with_col :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (|issued_col) |-> !((o_issued[0].kind inside {CMD_PREA, CMD_MRS})
                        || (o_issued[1].kind inside {CMD_PREA, CMD_MRS})));
  for (genvar p = 0; p < NUM_PHASES; p++) begin : g_idle_check
    a_idle_is_nop :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_issued[p].valid |-> (o_issued[p].kind == CMD_NOP));
  end

  // Grants follow offers and checks
  a_col_grant_offer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_col_grant |-> (i_col_cmd.valid && chk_col_ok[COL_CHK_COL][col_phase]));
  a_rg_col_grant_offer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rg_col_grant |-> (i_rg_col_cmd.valid && chk_col_ok[COL_CHK_RG][col_phase]));
  a_row_grant_offer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_row_grant |-> (i_row_cmd.valid && chk_row_ok[ROW_CHK_COL][row_phase]));
  a_rg_act_grant_offer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rg_act_grant |-> (i_rg_act_cmd.valid && chk_row_ok[ROW_CHK_RG][row_phase]));
  a_ref_grant_offer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ref_grant |-> (i_ref_cmd.valid && chk_row_ok[ROW_CHK_REF][row_phase]));
  a_mrs_grant_offer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mrs_grant |-> (i_mrs_cmd.valid && chk_row_ok[ROW_CHK_MISC][row_phase]));
  a_col_earliest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_col_grant |-> (col_phase == !col_ok[COL_CHK_COL][0]));
  a_one_col_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_col_grant && o_rg_col_grant));
  a_one_row_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_row_grant, o_rg_act_grant, o_ref_grant, o_mrs_grant}
  ));

  // Offer kinds
  a_col_path_row_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_row_cmd.valid |-> (i_row_cmd.kind inside {CMD_ACT, CMD_PRE}));
  a_rg_act_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rg_act_cmd.valid |-> (i_rg_act_cmd.kind == CMD_ACT));
  a_rg_first_outside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_rg_col_cmd.valid && i_rg_col_first) |-> !i_rg_seq_active);

  // A running sequence owns the column slot
  a_seq_owns_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rg_seq_active |-> !o_col_grant);
  a_window_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_rg_col_grant && i_rg_col_first) |-> !col_window);
  a_fill_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(fill_r) <= ROW_FILL);
  a_fill_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_col_grant && rg_first && !col_window) |-> (32'(fill_r) < ROW_FILL));

  // Row-class priority: no granted command passes a higher candidate that
  // could go
  a_row_priority :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (cand_win != '0) |-> ((cand_go & (cand_win - NUM_ROW_CAND'(1))) == '0));
  a_forced_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cand_go[CAND_REF_FORCED] |-> o_ref_grant);
  a_rg_act_before_col :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (cand_go[CAND_RG_ACT] && !cand_go[CAND_REF_FORCED]) |-> o_rg_act_grant);
  a_col_before_ref :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_ref_grant && !i_ref_cmd.forced) |-> !cand_go[CAND_COL] && !cand_go[CAND_RG_ACT]);
  a_mrs_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mrs_grant |-> (cand_go[CAND_MISC-1:0] == '0));

  // Recovery sequence
  a_recovery_silent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == ARB_RECOVER) |-> !issued_any && !o_col_grant && !o_row_grant
                                 && !o_rg_col_grant && !o_rg_act_grant
                                 && !o_ref_grant && !o_mrs_grant);
  a_prea_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == ARB_PREA) |-> !o_col_grant && !o_row_grant && !o_rg_col_grant
                              && !o_rg_act_grant && !o_ref_grant && !o_mrs_grant
                              && (!issued_any || (issued_row != '0
                                  && o_issued[row_phase].kind == CMD_PREA)));
  logic recovered_last_r;
  logic prea_granted_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      recovered_last_r <= 1'b0;
      prea_granted_r   <= 1'b0;
    end else begin
      recovered_last_r <= o_recovered;
      prea_granted_r   <= row_go && (row_kind == CMD_PREA);
    end
  end

  a_recovered_after_prea :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_recovered && !recovered_last_r) |-> prea_granted_r);
  a_ready_recovered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ready |-> (o_recovered && i_swept));
  a_recovered_stays :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) recovered_last_r |-> o_recovered);
  a_recovery_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(recovery_count_r) < RECOVERY_CYCLES);
  a_state_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r inside {ARB_RECOVER, ARB_PREA, ARB_RUN});

  // Every command goes out only in a phase whose exact check it passed
  for (genvar p = 0; p < NUM_PHASES; p++) begin : g_phase_check
    a_row_checked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issued_row[p] |-> (row_phase == 1'(p)) && (o_issued[p].kind == row_kind)
                        && (o_issued[p].bank == row_bank));
    a_col_checked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issued_col[p] |-> (rg_col_go ? chk_col_ok[COL_CHK_RG][p] : chk_col_ok[COL_CHK_COL][p])
                        && (o_issued[p].kind == col_sel.kind) && (o_issued[p].bank == col_sel.bank));
    a_col_not_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issued_col[p] |-> !(col_read ? hold_rd_r[p] : hold_wr_r[p]));
    a_path_marked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_issued_row_path[p] |-> o_issued[p].valid && (o_issued[p].kind inside {
        CMD_ACT, CMD_RD, CMD_RDA, CMD_WR, CMD_WRA}));
  end
  a_row_check_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    row_go |-> ((row_kind == CMD_REFPB) ? (chk_row_kind[ROW_CHK_REF] == CMD_REFPB)
                  : (row_kind == CMD_PREA || row_kind == CMD_MRS)
                    ? (chk_row_kind[ROW_CHK_MISC] == row_kind)
                  : row_rg ? (chk_row_kind[ROW_CHK_RG] == CMD_ACT)
                  : (chk_row_kind[ROW_CHK_COL] == row_kind)));

  // Owning path. Admission keeps the two paths off each other's banks, so
  // an offer to an open bank of the other path is an ordering fault.
  if (OFFER_CHECK) begin : g_offer_check
    for (genvar c = 0; c < NUM_COL_CHK; c++) begin : g_owner_col_offer
      a_owner_col_offer :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) (is_col_kind(
          chk_col_kind[c]
      ) && i_bank_open[chk_col_bank[c]]) |->
          (i_bank_row_path[chk_col_bank[c]] == chk_col_row_path[c]));
    end
    for (genvar c = 0; c < NUM_ROW_CHK; c++) begin : g_owner_row_offer
      a_owner_pre_offer :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ((chk_row_kind[c] == CMD_PRE) && i_bank_open[chk_row_bank[c]])
        |-> (i_bank_row_path[chk_row_bank[c]] == chk_row_row_path[c]));
    end
  end
`endif

endmodule
