// =============================================================================
// cou_cmd_arb.sv : command arbiter, phase packing and reset recovery
// =============================================================================

module cou_cmd_arb
  import cou_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Column path offers
    input  col_cmd_t i_col_cmd,
    output logic     o_col_grant,
    input  row_cmd_t i_row_cmd,
    output logic     o_row_grant,

    // Exact interval check
    output cmd_e                   o_chk_col_kind,
    output bank_t                  o_chk_col_bank,
    output cmd_e                   o_chk_row_kind,
    output bank_t                  o_chk_row_bank,
    input  logic  [NUM_PHASES-1:0] i_chk_col_ok,
    input  logic  [NUM_PHASES-1:0] i_chk_row_ok,

    // Commands granted this cycle, one per phase
    output issued_cmd_t [NUM_PHASES-1:0] o_issued,

    // Data path tags
    output logic  o_rd_issue_valid,
    output rtag_t o_rd_issue_tag,
    output logic  o_wr_issue_valid,
    output logic  o_wr_issue_phase,
    output wtag_t o_wr_issue_tag,

    // Recovery after reset finished
    output logic o_ready
);

  // ===========================================================================
  // States
  // ===========================================================================
  localparam int RECOVERY_W = $clog2(RECOVERY_CYCLES);

  typedef logic [RECOVERY_W-1:0] recovery_count_t;

  typedef enum logic [1:0] {
    ARB_RECOVER = 2'd0,
    ARB_PREA    = 2'd1,
    ARB_RUN     = 2'd2
  } arb_state_e;

  localparam issued_cmd_t IDLE_CMD = '{valid: 1'b0, kind: CMD_NOP, default: '0};

  // ===========================================================================
  // Signals
  // ===========================================================================
  arb_state_e      state_r;
  arb_state_e      state_nxt;
  recovery_count_t recovery_count_r;
  recovery_count_t recovery_count_nxt;

  logic            col_offer;
  logic            col_go;
  logic            col_phase;
  logic            col_read;
  logic            row_offer;
  cmd_e            row_kind;
  bank_t           row_bank;
  row_t            row_addr;
  logic            row_blocked;
  logic            row_go;
  logic            row_phase;

  // ===========================================================================
  // Candidates
  // ===========================================================================
  // During recovery the only row-class candidate is the arbiter's own PREA.
  assign col_offer = (state_r == ARB_RUN) && i_col_cmd.valid && is_col_kind(i_col_cmd.kind);
  assign row_offer = (state_r == ARB_PREA)
                  || ((state_r == ARB_RUN) && i_row_cmd.valid && is_row_kind(
      i_row_cmd.kind
  ));

  assign row_kind = (state_r == ARB_PREA) ? CMD_PREA : i_row_cmd.kind;
  assign row_bank = (state_r == ARB_PREA) ? '0 : i_row_cmd.bank;
  assign row_addr = (state_r == ARB_PREA) ? '0 : i_row_cmd.row;
  assign col_read = (i_col_cmd.kind == CMD_RD) || (i_col_cmd.kind == CMD_RDA);

  assign o_chk_col_kind = col_offer ? i_col_cmd.kind : CMD_NOP;
  assign o_chk_col_bank = i_col_cmd.bank;
  assign o_chk_row_kind = row_offer ? row_kind : CMD_NOP;
  assign o_chk_row_bank = row_bank;

  // ===========================================================================
  // Phase placement
  // ===========================================================================
  // Each check is monotone in phase, so the column command takes the earliest
  // phase it passes and the row-class command takes the other one. A
  // row-class command to the column's bank, or a PREA or MRS, waits for a
  // cycle without a column command.
  assign col_go = col_offer && (|i_chk_col_ok);
  assign col_phase = !i_chk_col_ok[0];
  assign row_blocked = col_go
                    && ((row_bank == i_col_cmd.bank) || (row_kind == CMD_PREA)
                        || (row_kind == CMD_MRS));
  assign row_phase = col_go ? !col_phase : !i_chk_row_ok[0];
  assign row_go = row_offer && !row_blocked && i_chk_row_ok[row_phase];

  always_comb begin
    for (int p = 0; p < NUM_PHASES; p++) begin
      o_issued[p] = IDLE_CMD;
      if (col_go && (col_phase == 1'(p))) begin
        o_issued[p].valid = 1'b1;
        o_issued[p].kind  = i_col_cmd.kind;
        o_issued[p].bank  = i_col_cmd.bank;
        o_issued[p].row   = i_col_cmd.row;
        o_issued[p].col   = i_col_cmd.col;
        o_issued[p].probe = i_col_cmd.probe;
      end else if (row_go && (row_phase == 1'(p))) begin
        o_issued[p].valid = 1'b1;
        o_issued[p].kind  = row_kind;
        o_issued[p].bank  = row_bank;
        o_issued[p].row   = row_addr;
      end
    end
  end

  // ===========================================================================
  // Grants and data path tags
  // ===========================================================================
  assign o_col_grant      = col_go;
  assign o_row_grant      = row_go && (state_r == ARB_RUN);

  assign o_rd_issue_valid = col_go && col_read;
  assign o_rd_issue_tag   = i_col_cmd.rtag;
  assign o_wr_issue_valid = col_go && !col_read;
  assign o_wr_issue_phase = col_phase;
  assign o_wr_issue_tag   = i_col_cmd.wtag;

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

  assign o_ready = (state_r == ARB_RUN);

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
    o_col_grant |-> (i_col_cmd.valid && i_chk_col_ok[col_phase]));
  a_row_grant_offer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_row_grant |-> (i_row_cmd.valid && i_chk_row_ok[row_phase]));
  a_col_earliest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_col_grant |-> (col_phase == !i_chk_col_ok[0]));

  // Recovery sequence
  a_recovery_silent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == ARB_RECOVER) |-> !issued_any && !o_col_grant && !o_row_grant);
  a_prea_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == ARB_PREA) |-> !o_col_grant && !o_row_grant
                              && (!issued_any || (issued_row != '0
                                  && o_issued[row_phase].kind == CMD_PREA)));
  logic ready_last_r;
  logic prea_granted_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_last_r   <= 1'b0;
      prea_granted_r <= 1'b0;
    end else begin
      ready_last_r   <= o_ready;
      prea_granted_r <= row_go && (row_kind == CMD_PREA);
    end
  end

  a_ready_after_prea :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_ready && !ready_last_r) |-> prea_granted_r);
  a_recovery_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(recovery_count_r) < RECOVERY_CYCLES);
  a_state_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r inside {ARB_RECOVER, ARB_PREA, ARB_RUN});

  // Every command goes out only in a phase whose exact check it passed
  for (genvar p = 0; p < NUM_PHASES; p++) begin : g_phase_check
    a_row_checked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issued_row[p] |-> (i_chk_row_ok[p] && (o_issued[p].kind == o_chk_row_kind)
                         && (o_issued[p].bank == o_chk_row_bank)));
    a_col_checked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issued_col[p] |-> (i_chk_col_ok[p] && (o_issued[p].kind == o_chk_col_kind)
                         && (o_issued[p].bank == o_chk_col_bank)));
  end
`endif

endmodule
