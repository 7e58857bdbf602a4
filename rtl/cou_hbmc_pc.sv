// =============================================================================
// cou_hbmc_pc.sv : Courante-HBMC pseudo-channel back end
// =============================================================================

module cou_hbmc_pc
  import cou_pkg::*;
  import cou_timing_pkg::*;
#(
    parameter int PC = 0
) (
    // Clock and reset
    input logic i_clk,
    input logic i_rst_n,

    // Configuration
    input timing_t                                  i_timing,
    input sched_cfg_t                               i_sched_cfg,
    input logic       [ NUM_REQS-1:0][WEIGHT_W-1:0] i_weight,
    input logic       [    AGE_W-1:0]               i_row_age,
    input logic                                     i_ecc_en,
    input logic                                     i_refresh_en,
    input logic       [REF_CAP_W-1:0]               i_ref_cap,

    // Admission and retirement
    input  logic                    i_adm_valid,
    input  adm_t                    i_adm,
    input  logic    [ NUM_VBAS-1:0] i_col_held,
    input  logic                    i_train_busy,
    output logic                    o_rd_retire_valid,
    output req_id_t                 o_rd_retire_src,
    output logic                    o_wr_retire_valid,
    output req_id_t                 o_wr_retire_src,
    output logic                    o_row_retire_valid,
    output logic                    o_row_retire_write,
    output logic    [NUM_BANKS-1:0] o_col_pending,
    output logic    [ NUM_VBAS-1:0] o_row_pending,
    output logic    [ NUM_VBAS-1:0] o_row_owned,
    output logic    [ NUM_VBAS-1:0] o_vba_block,
    output logic                    o_ready,

    // Row path to admission and to the ports
    output vba_state_e  [   NUM_VBAS-1:0] o_vba_state,
    output logic                          o_token_valid,
    output vba_t                          o_token_vba,
    output row_entry_t  [ROW_QUEUE_N-1:0] o_entry,
    output row_credit_t [   NUM_REQS-1:0] o_row_credit,
    output logic        [  NUM_PORTS-1:0] o_row_rd_wait,
    input  logic        [  NUM_PORTS-1:0] i_rsv_ok,
    input  logic        [  NUM_PORTS-1:0] i_promote,
    output logic                          o_rd_start_valid,
    output port_t                         o_rd_start_port,
    output burst_t                        o_rd_start_burst,

    // Write data from the ports and the maintenance requester
    input  logic      [NUM_REQS-1:0] i_wb_valid,
    input  wb_slot_t  [NUM_REQS-1:0] i_wb_slot,
    input  axi_data_t [NUM_REQS-1:0] i_wb_data,
    input  axi_strb_t [NUM_REQS-1:0] i_wb_strb,
    output logic      [NUM_REQS-1:0] o_wb_ready,
    output logic                     o_wb_free_valid,
    output wb_slot_t                 o_wb_free_slot,

    // Read data to the return buffers
    output logic      o_rb_valid,
    output req_id_t   o_rb_port,
    output rb_slot_t  o_rb_slot,
    output axi_data_t o_rb_data,
    output logic      o_rb_err,

    // Training and drift tracking
    input  row_cmd_t                   i_mrs_cmd,
    output logic                       o_mrs_grant,
    input  logic      [ NUM_BANKS-1:0] i_maint_bank_close,
    input  logic      [NUM_PHASES-1:0] i_hold_rd_next,
    input  logic      [NUM_PHASES-1:0] i_hold_wr_next,
    output logic                       o_maint_valid,
    output phy_data_t                  o_maint_data,
    output logic                       o_rd_inflight,
    output logic                       o_wr_inflight,
    output logic                       o_ref_shadow,

    // Status counts
    output ecc_event_t       o_ecc_event,
    output logic       [3:0] o_ecc_corr_inc,
    output logic       [3:0] o_ecc_uncorr_inc,
    output logic             o_gate_error,
    output logic             o_ref_postpone_inc,
    output logic             o_ref_forced_inc,

    // PHY command phases
    output logic   [NUM_PHASES-1:0] o_phy_cmd_valid,
    output cmd_e   [NUM_PHASES-1:0] o_phy_cmd_kind,
    output bank_t  [NUM_PHASES-1:0] o_phy_cmd_bank,
    output row_t   [NUM_PHASES-1:0] o_phy_cmd_row,
    output col_t   [NUM_PHASES-1:0] o_phy_cmd_col,
    output probe_t [NUM_PHASES-1:0] o_phy_cmd_probe,

    // PHY write data
    output logic       o_phy_wdata_valid,
    output logic       o_phy_wdata_phase,
    output phy_data_t  o_phy_wdata,
    output word_mask_t o_phy_wmask,

    // PHY read data
    input lane_mask_t i_phy_rdata_valid,
    input phy_data_t  i_phy_rdata
);

  // ===========================================================================
  // Signals
  // ===========================================================================
  // Candidates of the command arbiter's exact check

  // Bank state and intervals
  logic        [ NUM_BANKS-1:0]                bank_open;
  row_t        [ NUM_BANKS-1:0]                bank_row;
  // Banks open for the row path, which the column scheduler must not close
  logic        [ NUM_BANKS-1:0]                bank_row_path;
  logic        [NUM_PHASES-1:0][NUM_BANKS-1:0] ready_act;
  logic        [NUM_PHASES-1:0][NUM_BANKS-1:0] ready_pre;
  logic        [NUM_PHASES-1:0][NUM_BANKS-1:0] ready_rd;
  logic        [NUM_PHASES-1:0][NUM_BANKS-1:0] ready_wr;

  // Column scheduler offers
  col_cmd_t                                    col_cmd;
  logic                                        col_grant;
  row_cmd_t                                    col_row_cmd;
  logic                                        col_row_grant;
  logic                                        col_work;

  // Exact check
  legal_t                                      legal;

  // Issued commands
  issued_cmd_t [NUM_PHASES-1:0]                issued;
  logic        [NUM_PHASES-1:0]                issued_row_path;
  logic                                        recovered;
  logic                                        rd_issue_valid;
  rtag_t                                       rd_issue_tag;
  logic                                        wr_issue_valid;
  logic                                        wr_issue_phase;
  wtag_t                                       wr_issue_tag;

  // Write launch and read-modify-write merge
  logic                                        wdata_valid;
  logic                                        wdata_phase;
  phy_data_t                                   wdata;
  word_mask_t                                  wmask;
  logic                                        rmw_valid;
  rmw_idx_t                                    rmw_idx;
  axi_data_t                                   rmw_data;
  word_mask_t                                  rmw_bad;

  // Row generator and refresh engine offers
  row_cmd_t                                    rg_act_cmd;
  logic                                        rg_act_grant;
  col_cmd_t                                    rg_col_cmd;
  logic                                        rg_col_grant;
  logic                                        rg_col_first;
  logic                                        rg_seq_active;
  logic                                        row_work;
  ref_cmd_t                                    ref_cmd;
  logic                                        ref_grant;
  logic                                        swept;

  // Bank and VBA blocks
  logic        [ NUM_BANKS-1:0]                rg_bank_need;
  logic        [ NUM_BANKS-1:0]                ref_bank_need;
  logic        [ NUM_BANKS-1:0]                ref_bank_block;
  logic        [ NUM_BANKS-1:0]                bank_need;
  logic        [  NUM_VBAS-1:0]                vba_refreshing;

  // ===========================================================================
  // Units
  // ===========================================================================
  // Close requests of the row path, refresh and training to the column scheduler
  assign bank_need = rg_bank_need | ref_bank_need | i_maint_bank_close;

  // Column scheduler
  cou_col_sched u_col_sched (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cfg            (i_sched_cfg),
      .i_adm_valid      (i_adm_valid),
      .i_adm            (i_adm),
      .o_rd_retire_valid(o_rd_retire_valid),
      .o_rd_retire_src  (o_rd_retire_src),
      .o_wr_retire_valid(o_wr_retire_valid),
      .o_wr_retire_src  (o_wr_retire_src),
      .o_bank_pending   (o_col_pending),
      .i_bank_need      (bank_need & ~bank_row_path),
      .i_bank_block     (ref_bank_block & ~bank_row_path),
      .i_bank_open      (bank_open),
      .i_bank_row       (bank_row),
      .i_ready_act      (ready_act),
      .i_ready_pre      (ready_pre),
      .i_ready_rd       (ready_rd),
      .i_ready_wr       (ready_wr),
      .o_col_cmd        (col_cmd),
      .i_col_grant      (col_grant),
      .o_row_cmd        (col_row_cmd),
      .i_row_grant      (col_row_grant),
      .o_work           (col_work),
      .i_rmw_done_valid (rmw_valid),
      .i_rmw_done_idx   (rmw_idx)
  );

  // Row command generator
  cou_row_gen #(
      .PC(PC)
  ) u_row_gen (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_timing          (i_timing),
      .i_weight          (i_weight),
      .i_row_age         (i_row_age),
      .i_adm_valid       (i_adm_valid),
      .i_adm             (i_adm),
      .i_train_busy      (i_train_busy),
      .i_rsv_ok          (i_rsv_ok),
      .i_promote         (i_promote),
      .o_rd_start_valid  (o_rd_start_valid),
      .o_rd_start_port   (o_rd_start_port),
      .o_rd_start_burst  (o_rd_start_burst),
      .i_col_pending     (o_col_pending),
      .i_col_held        (i_col_held),
      .o_row_retire_valid(o_row_retire_valid),
      .o_row_retire_write(o_row_retire_write),
      .o_row_pending     (o_row_pending),
      .o_row_work        (row_work),
      .o_vba_state       (o_vba_state),
      .o_bank_need       (rg_bank_need),
      .o_token_valid     (o_token_valid),
      .o_token_vba       (o_token_vba),
      .o_entry           (o_entry),
      .o_row_credit      (o_row_credit),
      .o_row_rd_wait     (o_row_rd_wait),
      .i_bank_open       (bank_open),
      .i_ready_act       (ready_act),
      .i_ready_rd        (ready_rd),
      .i_ready_wr        (ready_wr),
      .i_issued          (issued),
      .i_ref_block       (o_vba_block),
      .i_vba_refreshing  (vba_refreshing),
      .o_act_cmd         (rg_act_cmd),
      .i_act_grant       (rg_act_grant),
      .o_col_cmd         (rg_col_cmd),
      .i_col_grant       (rg_col_grant),
      .o_col_first       (rg_col_first),
      .o_seq_active      (rg_seq_active)
  );

  // VBAs held by a chosen or running sequence
  always_comb begin
    for (int v = 0; v < NUM_VBAS; v++) begin
      o_row_owned[v] = o_vba_state[v] inside {VBA_READING, VBA_WRITING};
    end
  end

  // Refresh engine
  cou_refresh u_refresh (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_refresh_en    (i_refresh_en),
      .i_ref_cap       (i_ref_cap),
      .i_timing        (i_timing),
      .i_issued        (issued),
      .i_recovered     (recovered),
      .o_swept         (swept),
      .i_row_pending   (o_row_pending),
      .i_col_pending   (o_col_pending),
      .i_bank_open     (bank_open),
      .o_ref_cmd       (ref_cmd),
      .i_ref_grant     (ref_grant),
      .o_bank_need     (ref_bank_need),
      .o_bank_block    (ref_bank_block),
      .o_vba_block     (o_vba_block),
      .o_vba_refreshing(vba_refreshing),
      .o_shadow        (o_ref_shadow),
      .o_postpone_inc  (o_ref_postpone_inc),
      .o_forced_inc    (o_ref_forced_inc)
  );

  // Bank state and intervals
  cou_timing u_timing (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_timing         (i_timing),
      .i_issued         (issued),
      .i_issued_row_path(issued_row_path),
      .o_bank_open      (bank_open),
      .o_bank_row_path  (bank_row_path),
      .o_bank_row       (bank_row),
      .o_ready_act      (ready_act),
      .o_ready_pre      (ready_pre),
      .o_ready_rd       (ready_rd),
      .o_ready_wr       (ready_wr),
      .o_legal          (legal)
  );

  // Command arbiter
  cou_cmd_arb u_cmd_arb (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_col_cmd        (col_cmd),
      .o_col_grant      (col_grant),
      .i_row_cmd        (col_row_cmd),
      .o_row_grant      (col_row_grant),
      .i_col_work       (col_work),
      .i_rg_act_cmd     (rg_act_cmd),
      .o_rg_act_grant   (rg_act_grant),
      .i_rg_col_cmd     (rg_col_cmd),
      .o_rg_col_grant   (rg_col_grant),
      .i_rg_col_first   (rg_col_first),
      .i_rg_seq_active  (rg_seq_active),
      .i_ref_cmd        (ref_cmd),
      .o_ref_grant      (ref_grant),
      .i_mrs_cmd        (i_mrs_cmd),
      .o_mrs_grant      (o_mrs_grant),
      .i_legal          (legal),
      .i_bank_open      (bank_open),
      .i_bank_row_path  (bank_row_path),
      .i_hold_rd_next   (i_hold_rd_next),
      .i_hold_wr_next   (i_hold_wr_next),
      .o_issued         (issued),
      .o_issued_row_path(issued_row_path),
      .o_rd_issue_valid (rd_issue_valid),
      .o_rd_issue_tag   (rd_issue_tag),
      .o_wr_issue_valid (wr_issue_valid),
      .o_wr_issue_phase (wr_issue_phase),
      .o_wr_issue_tag   (wr_issue_tag),
      .o_recovered      (recovered),
      .i_swept          (swept),
      .o_ready          (o_ready)
  );

  // Write buffer
  cou_wbuf u_wbuf (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_wl            (i_timing.wl),
      .i_ecc_en        (i_ecc_en),
      .i_wr_valid      (i_wb_valid),
      .i_wr_slot       (i_wb_slot),
      .i_wr_data       (i_wb_data),
      .i_wr_strb       (i_wb_strb),
      .o_wr_ready      (o_wb_ready),
      .i_wr_issue_valid(wr_issue_valid),
      .i_wr_issue_phase(wr_issue_phase),
      .i_wr_issue_tag  (wr_issue_tag),
      .i_rmw_valid     (rmw_valid),
      .i_rmw_idx       (rmw_idx),
      .i_rmw_data      (rmw_data),
      .i_rmw_bad       (rmw_bad),
      .o_wdata_valid   (wdata_valid),
      .o_wdata_phase   (wdata_phase),
      .o_wdata         (wdata),
      .o_wmask         (wmask),
      .o_free_valid    (o_wb_free_valid),
      .o_free_slot     (o_wb_free_slot),
      .o_wr_inflight   (o_wr_inflight)
  );

  // Read path
  cou_rdpath #(
      .PC(PC)
  ) u_rdpath (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_rd_lat         (i_timing.rd_lat),
      .i_ecc_en         (i_ecc_en),
      .i_phy_rdata_valid(i_phy_rdata_valid),
      .i_phy_rdata      (i_phy_rdata),
      .i_rd_issue_valid (rd_issue_valid),
      .i_rd_issue_tag   (rd_issue_tag),
      .o_rb_valid       (o_rb_valid),
      .o_rb_port        (o_rb_port),
      .o_rb_slot        (o_rb_slot),
      .o_rb_data        (o_rb_data),
      .o_rb_err         (o_rb_err),
      .o_rmw_valid      (rmw_valid),
      .o_rmw_idx        (rmw_idx),
      .o_rmw_data       (rmw_data),
      .o_rmw_bad        (rmw_bad),
      .o_maint_valid    (o_maint_valid),
      .o_maint_data     (o_maint_data),
      .o_ecc_event      (o_ecc_event),
      .o_ecc_corr_inc   (o_ecc_corr_inc),
      .o_ecc_uncorr_inc (o_ecc_uncorr_inc),
      .o_gate_error     (o_gate_error),
      .o_rd_inflight    (o_rd_inflight)
  );

  // PHY interface
  cou_phy_if u_phy_if (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_issued         (issued),
      .i_wdata_valid    (wdata_valid),
      .i_wdata_phase    (wdata_phase),
      .i_wdata          (wdata),
      .i_wmask          (wmask),
      .o_phy_cmd_valid  (o_phy_cmd_valid),
      .o_phy_cmd_kind   (o_phy_cmd_kind),
      .o_phy_cmd_bank   (o_phy_cmd_bank),
      .o_phy_cmd_row    (o_phy_cmd_row),
      .o_phy_cmd_col    (o_phy_cmd_col),
      .o_phy_cmd_probe  (o_phy_cmd_probe),
      .o_phy_wdata_valid(o_phy_wdata_valid),
      .o_phy_wdata_phase(o_phy_wdata_phase),
      .o_phy_wdata      (o_phy_wdata),
      .o_phy_wmask      (o_phy_wmask)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Progress of the pseudo-channel. While requests are queued in either
  // path, some command issues at least every quiet_limit cycles. The longest
  // legal gap is a VBA that holds all the queued work being closed and
  // refreshed: write recovery and precharge of its last column, tRC, the
  // tRFCpb of its batch, and the registered offers of the refresh-at-cap
  // bound, with margin. Rows left unchosen while training runs do not
  // count, because none is chosen until training ends, and nor do row reads
  // whose port cannot reserve return space for them.
  localparam int PROGRESS_MARGIN = 64;

  logic [31:0] quiet_limit;
  logic [31:0] quiet_r;
  logic        work_queued;
  logic        issued_any;

  assign quiet_limit = ((32'(i_timing.t_rfcpb) + 32'(i_timing.t_rc) + 32'(i_timing.wl)
                         + 32'(i_timing.t_wr) + 32'(i_timing.t_rp) + 32'd2) >> 1)
                     + 32'(PROGRESS_MARGIN);

  assign work_queued = (|o_row_owned) || (|o_col_pending) || (row_work && !i_train_busy);
  assign issued_any = issued[0].valid || issued[1].valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quiet_r <= '0;
    end else if (issued_any || !work_queued) begin
      quiet_r <= '0;
    end else begin
      quiet_r <= quiet_r + 1'b1;
    end
  end

  a_pc_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) quiet_r <= quiet_limit)
  else $error("pseudo-channel %0d: no command for %0d cycles with requests queued", PC, quiet_r);
`endif

endmodule
