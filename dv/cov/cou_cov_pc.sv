// =============================================================================
// cou_cov_pc.sv : cover points of one pseudo-channel back end
// =============================================================================

module cou_cov_pc
  import cou_pkg::*;
  import cou_secded_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_ecc_en,

    // Admission
    input logic i_adm_valid,
    input adm_t i_adm,

    // Refresh engine
    input ref_cmd_t                 i_ref_cmd,
    input logic                     i_ref_grant,
    input logic     [NUM_BANKS-1:0] i_ref_bank_need,
    input logic     [NUM_BANKS-1:0] i_ref_bank_block,
    input logic     [ NUM_VBAS-1:0] i_vba_block,
    input logic                     i_ref_shadow,
    input logic                     i_ref_postpone_inc,
    input logic                     i_ref_forced_inc,
    input logic                     i_swept,

    // Column and row path commands at the command arbiter
    input col_cmd_t i_col_cmd,
    input logic     i_col_grant,
    input col_cmd_t i_rg_col_cmd,
    input logic     i_rg_col_grant,

    // Read path and write-buffer merge
    input logic       i_rb_valid,
    input logic       i_rb_err,
    input ecc_event_t i_ecc_event,
    input logic       i_rmw_valid,
    input word_mask_t i_rmw_bad,

    // PHY command phases
    input logic [NUM_PHASES-1:0] i_phy_cmd_valid,
    input cmd_e [NUM_PHASES-1:0] i_phy_cmd_kind
);

  // ===========================================================================
  // PHY command kinds in both phases
  // ===========================================================================
  covergroup cg_phy_cmd with function sample (cmd_e kind, bit phase);
    cp_kind: coverpoint kind {
      bins act = {CMD_ACT};
      bins pre = {CMD_PRE};
      bins prea = {CMD_PREA};
      bins rd = {CMD_RD};
      bins rda = {CMD_RDA};
      bins wr = {CMD_WR};
      bins wra = {CMD_WRA};
      bins refpb = {CMD_REFPB};
      bins mrs = {CMD_MRS};
    }
    cp_phase: coverpoint phase;
    x_kind_phase: cross cp_kind, cp_phase;
  endgroup

  cg_phy_cmd phy_cmd_cg = new();

  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      for (int ph = 0; ph < NUM_PHASES; ph++) begin
        if (i_phy_cmd_valid[ph]) begin
          phy_cmd_cg.sample(i_phy_cmd_kind[ph], ph[0]);
        end
      end
    end
  end

  // The same points as named cover properties, one per kind and phase
`define COU_COV_PHY(NAME, KIND)                                                   \
  c_phy_``NAME``_phase0 :                                                          \
  cover property (@(posedge i_clk) disable iff (!i_rst_n)                          \
    i_phy_cmd_valid[0] && (i_phy_cmd_kind[0] == KIND));                            \
  c_phy_``NAME``_phase1 :                                                          \
  cover property (@(posedge i_clk) disable iff (!i_rst_n)                          \
    i_phy_cmd_valid[1] && (i_phy_cmd_kind[1] == KIND));

  `COU_COV_PHY(act, CMD_ACT)
  `COU_COV_PHY(pre, CMD_PRE)
  `COU_COV_PHY(prea, CMD_PREA)
  `COU_COV_PHY(rd, CMD_RD)
  `COU_COV_PHY(rda, CMD_RDA)
  `COU_COV_PHY(wr, CMD_WR)
  `COU_COV_PHY(wra, CMD_WRA)
  `COU_COV_PHY(refpb, CMD_REFPB)
  `COU_COV_PHY(mrs, CMD_MRS)
`undef COU_COV_PHY

  // ===========================================================================
  // WR_row to a VBA with a refresh due
  // ===========================================================================
  vba_t  adm_vba;
  bank_t adm_bank_a;
  bank_t adm_bank_b;
  logic  adm_wr_row;
  logic  need_a;
  logic  need_b;

  assign adm_vba    = bank_vba(i_adm.req.bank);
  assign adm_bank_a = vba_bank_a(adm_vba);
  assign adm_bank_b = adm_bank_a + BANK_W'(4);
  assign adm_wr_row = i_adm_valid && i_adm.req.row && i_adm.req.write;
  assign need_a     = i_ref_bank_need[adm_bank_a];
  assign need_b     = i_ref_bank_need[adm_bank_b];

  c_wr_row_refresh_due :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) adm_wr_row && (need_a || need_b));

  // The batch that follows such a WR_row. The VBA of the last WR_row admitted
  // while its batch was owed and not yet offered is kept until the first
  // REFPB to that VBA. Only the head batch is owed, so one VBA is enough, and
  // a cleared refresh_en drops the batch and with it the wait.
  logic  due_wait_r;
  vba_t  due_vba_r;
  bank_t due_bank_a;
  logic  due_admit;
  logic  due_refpb;

  assign due_bank_a = vba_bank_a(due_vba_r);
  assign due_admit  = adm_wr_row && (need_a || need_b) && !i_vba_block[adm_vba];
  assign due_refpb  = due_wait_r && i_ref_grant && (i_ref_cmd.bank == due_bank_a);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      due_wait_r <= 1'b0;
      due_vba_r  <= '0;
    end else if (due_admit) begin
      due_wait_r <= 1'b1;
      due_vba_r  <= adm_vba;
    end else if (due_refpb || !i_ref_bank_need[due_bank_a]) begin
      due_wait_r <= 1'b0;
    end
  end

  c_wr_row_then_refresh_same_vba :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) due_refpb);

  // ===========================================================================
  // Row read followed by a column write
  // ===========================================================================
  // Set by a row-path read column, cleared by any other column command, so a
  // column-path write seen with it set follows the row read directly.
  logic row_read_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_read_last_r <= 1'b0;
    end else if (i_rg_col_grant) begin
      row_read_last_r <= i_rg_col_cmd.kind inside {CMD_RD, CMD_RDA};
    end else if (i_col_grant) begin
      row_read_last_r <= 1'b0;
    end
  end

  c_row_read_then_col_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    row_read_last_r && i_col_grant && (i_col_cmd.kind inside {CMD_WR, CMD_WRA}));

  // ===========================================================================
  // Refresh paths
  // ===========================================================================
  c_refresh_on_time :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ref_grant && i_ref_cmd.valid && !i_ref_cmd.forced);
  c_refresh_postponed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ref_postpone_inc);
  c_refresh_forced :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ref_grant && i_ref_cmd.valid && i_ref_cmd.forced);
  c_refresh_cap_vba_closed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |i_vba_block);
  c_refresh_shadow_maint_admit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ref_shadow && i_adm_valid && (i_adm.src == req_id_t'(MAINT_REQ)));
  c_refresh_sweep_after_reset :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_swept);

  // ===========================================================================
  // ECC outcomes
  // ===========================================================================
  c_ecc_clean :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ecc_en && i_rb_valid && !i_rb_err && !i_ecc_event.valid);
  c_ecc_corrected :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ecc_event.valid && !i_ecc_event.uncorrectable);
  c_ecc_uncorrected :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ecc_event.valid && i_ecc_event.uncorrectable);
  c_ecc_uncorrected_r_slverr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_rb_valid && i_rb_err);
  c_ecc_poison_written :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ecc_en && i_rmw_valid && (i_rmw_bad != '0));
  c_ecc_poison_read :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ecc_event.valid && i_ecc_event.uncorrectable && (i_ecc_event.syndrome == POISON_FLIP));

endmodule
