// =============================================================================
// cou_hbmc.sv : Courante-HBMC channel controller top level
// =============================================================================

module cou_hbmc
  import cou_pkg::*;
(
    // Core clock and reset
    input logic i_clk,
    input logic i_rst_n,

    // APB clock and reset
    input logic i_pclk,
    input logic i_prst_n,

    // AXI write address
    input  logic      [NUM_PORTS-1:0]                 i_axi_awvalid,
    output logic      [NUM_PORTS-1:0]                 o_axi_awready,
    input  axi_id_t   [NUM_PORTS-1:0]                 i_axi_awid,
    input  axi_addr_t [NUM_PORTS-1:0]                 i_axi_awaddr,
    input  logic      [NUM_PORTS-1:0][           7:0] i_axi_awlen,
    input  logic      [NUM_PORTS-1:0][           2:0] i_axi_awsize,
    input  logic      [NUM_PORTS-1:0][           1:0] i_axi_awburst,
    input  logic      [NUM_PORTS-1:0][AXI_USER_W-1:0] i_axi_awuser,

    // AXI write data
    input  logic      [NUM_PORTS-1:0] i_axi_wvalid,
    output logic      [NUM_PORTS-1:0] o_axi_wready,
    input  axi_data_t [NUM_PORTS-1:0] i_axi_wdata,
    input  axi_strb_t [NUM_PORTS-1:0] i_axi_wstrb,
    input  logic      [NUM_PORTS-1:0] i_axi_wlast,

    // AXI write response
    output logic    [NUM_PORTS-1:0]      o_axi_bvalid,
    input  logic    [NUM_PORTS-1:0]      i_axi_bready,
    output axi_id_t [NUM_PORTS-1:0]      o_axi_bid,
    output logic    [NUM_PORTS-1:0][1:0] o_axi_bresp,

    // AXI read address
    input  logic      [NUM_PORTS-1:0]                 i_axi_arvalid,
    output logic      [NUM_PORTS-1:0]                 o_axi_arready,
    input  axi_id_t   [NUM_PORTS-1:0]                 i_axi_arid,
    input  axi_addr_t [NUM_PORTS-1:0]                 i_axi_araddr,
    input  logic      [NUM_PORTS-1:0][           7:0] i_axi_arlen,
    input  logic      [NUM_PORTS-1:0][           2:0] i_axi_arsize,
    input  logic      [NUM_PORTS-1:0][           1:0] i_axi_arburst,
    input  logic      [NUM_PORTS-1:0][AXI_USER_W-1:0] i_axi_aruser,

    // AXI read data
    output logic      [NUM_PORTS-1:0]      o_axi_rvalid,
    input  logic      [NUM_PORTS-1:0]      i_axi_rready,
    output axi_id_t   [NUM_PORTS-1:0]      o_axi_rid,
    output axi_data_t [NUM_PORTS-1:0]      o_axi_rdata,
    output logic      [NUM_PORTS-1:0][1:0] o_axi_rresp,
    output logic      [NUM_PORTS-1:0]      o_axi_rlast,

    // APB
    input  logic                  i_apb_psel,
    input  logic                  i_apb_penable,
    input  logic                  i_apb_pwrite,
    input  logic [APB_ADDR_W-1:0] i_apb_paddr,
    input  logic [APB_DATA_W-1:0] i_apb_pwdata,
    output logic [APB_DATA_W-1:0] o_apb_prdata,
    output logic                  o_apb_pready,
    output logic                  o_apb_pslverr,

    // PHY command phases
    output logic  [NUM_PC-1:0][NUM_PHASES-1:0] o_phy_cmd_valid,
    output cmd_e  [NUM_PC-1:0][NUM_PHASES-1:0] o_phy_cmd_kind,
    output bank_t [NUM_PC-1:0][NUM_PHASES-1:0] o_phy_cmd_bank,
    output row_t  [NUM_PC-1:0][NUM_PHASES-1:0] o_phy_cmd_row,
    output col_t  [NUM_PC-1:0][NUM_PHASES-1:0] o_phy_cmd_col,
    output probe_t [NUM_PC-1:0][NUM_PHASES-1:0] o_phy_cmd_probe,

    // PHY write data
    output logic       [NUM_PC-1:0] o_phy_wdata_valid,
    output logic       [NUM_PC-1:0] o_phy_wdata_phase,
    output phy_data_t  [NUM_PC-1:0] o_phy_wdata,
    output word_mask_t [NUM_PC-1:0] o_phy_wmask,

    // PHY read data
    input lane_mask_t [NUM_PC-1:0] i_phy_rdata_valid,
    input phy_data_t  [NUM_PC-1:0] i_phy_rdata,

    // PHY control
    output logic                             o_phyctl_valid,
    output logic                             o_phyctl_pc,
    output phyctl_sel_e                      o_phyctl_sel,
    output logic        [PHYCTL_INDEX_W-1:0] o_phyctl_index,
    output logic        [PHYCTL_VALUE_W-1:0] o_phyctl_value,

    // Interrupt
    output logic o_irq
);

  // ===========================================================================
  // Signals
  // ===========================================================================
  // Configuration
  timing_t                                           timing;
  qos_cfg_t                                          qos_cfg;
  partition_t  [     NUM_PORTS-1:0]                  partition;
  sched_cfg_t                                        sched_cfg;
  logic                                              ecc_en;
  logic                                              refresh_en;
  logic        [     REF_CAP_W-1:0]                  ref_cap;
  logic                                              train_start;
  logic        [DRIFT_PERIOD_W-1:0]                  drift_period;
  logic        [DRIFT_BUDGET_W-1:0]                  drift_budget;

  // Register bridge
  logic                                              reg_req;
  logic                                              reg_write;
  logic        [    APB_ADDR_W-1:0]                  reg_addr;
  logic        [    APB_DATA_W-1:0]                  reg_wdata;
  logic                                              reg_ack;
  logic        [    APB_DATA_W-1:0]                  reg_rdata;

  // Port to arbiter, per port and pseudo-channel
  logic        [     NUM_PORTS-1:0][     NUM_PC-1:0] port_req_valid;
  req_t        [     NUM_PORTS-1:0][     NUM_PC-1:0] port_req;
  logic        [     NUM_PORTS-1:0][     NUM_PC-1:0] port_req_grant;

  // Return-space flags, per port and pseudo-channel
  logic        [     NUM_PORTS-1:0][     NUM_PC-1:0] port_rsv_ok;
  logic        [     NUM_PORTS-1:0][     NUM_PC-1:0] port_promote;
  logic        [     NUM_PORTS-1:0][     NUM_PC-1:0] port_parked;

  // Port to write buffer
  logic        [     NUM_PORTS-1:0][     NUM_PC-1:0] port_wb_valid;
  wb_slot_t    [     NUM_PORTS-1:0][     NUM_PC-1:0] port_wb_slot;
  axi_data_t   [     NUM_PORTS-1:0][     NUM_PC-1:0] port_wb_data;
  axi_strb_t   [     NUM_PORTS-1:0][     NUM_PC-1:0] port_wb_strb;
  logic        [     NUM_PORTS-1:0][     NUM_PC-1:0] port_wb_ready;
  logic        [     NUM_PORTS-1:0][     NUM_PC-1:0] port_wb_free_valid;
  wb_slot_t    [     NUM_PORTS-1:0][     NUM_PC-1:0] port_wb_free_slot;

  // Read path to return buffers
  logic        [     NUM_PORTS-1:0][     NUM_PC-1:0] port_rb_valid;
  rb_slot_t    [     NUM_PORTS-1:0][     NUM_PC-1:0] port_rb_slot;
  axi_data_t   [     NUM_PORTS-1:0][     NUM_PC-1:0] port_rb_data;
  logic        [     NUM_PORTS-1:0][     NUM_PC-1:0] port_rb_err;

  // Port statistics
  logic        [     NUM_PORTS-1:0]                  stat_rd_beat;
  logic        [     NUM_PORTS-1:0]                  stat_wr_beat;
  logic        [     NUM_PORTS-1:0]                  stat_rd_first;
  logic        [     NUM_PORTS-1:0][      LAT_W-1:0] stat_rd_lat;

  // Admission and retirement per pseudo-channel
  logic        [        NUM_PC-1:0][   NUM_REQS-1:0] arb_req_valid;
  req_t        [        NUM_PC-1:0][   NUM_REQS-1:0] arb_req;
  logic        [        NUM_PC-1:0][   NUM_REQS-1:0] arb_req_grant;
  logic        [        NUM_PC-1:0]                  adm_valid;
  adm_t        [        NUM_PC-1:0]                  adm;
  logic        [        NUM_PC-1:0]                  rd_retire_valid;
  req_id_t     [        NUM_PC-1:0]                  rd_retire_src;
  logic        [        NUM_PC-1:0]                  wr_retire_valid;
  req_id_t     [        NUM_PC-1:0]                  wr_retire_src;
  logic        [        NUM_PC-1:0][  NUM_BANKS-1:0] col_pending;
  logic        [        NUM_PC-1:0]                  pc_ready;

  // Write data and slot release per pseudo-channel
  logic        [        NUM_PC-1:0][   NUM_REQS-1:0] wb_wr_valid;
  wb_slot_t    [        NUM_PC-1:0][   NUM_REQS-1:0] wb_wr_slot;
  axi_data_t   [        NUM_PC-1:0][   NUM_REQS-1:0] wb_wr_data;
  axi_strb_t   [        NUM_PC-1:0][   NUM_REQS-1:0] wb_wr_strb;
  logic        [        NUM_PC-1:0][   NUM_REQS-1:0] wb_wr_ready;
  logic        [        NUM_PC-1:0]                  wb_free_valid;
  wb_slot_t    [        NUM_PC-1:0]                  wb_free_slot;

  // Read data, training captures and status per pseudo-channel
  logic        [        NUM_PC-1:0]                  rb_valid;
  req_id_t     [        NUM_PC-1:0]                  rb_port;
  rb_slot_t    [        NUM_PC-1:0]                  rb_slot;
  axi_data_t   [        NUM_PC-1:0]                  rb_data;
  logic        [        NUM_PC-1:0]                  rb_err;
  logic        [        NUM_PC-1:0]                  maint_valid;
  phy_data_t   [        NUM_PC-1:0]                  maint_data;
  ecc_event_t  [        NUM_PC-1:0]                  ecc_event;
  logic        [        NUM_PC-1:0][            3:0] ecc_corr_inc;
  logic        [        NUM_PC-1:0][            3:0] ecc_uncorr_inc;
  logic        [        NUM_PC-1:0]                  gate_error;

  // Row path and refresh per pseudo-channel
  logic        [        NUM_PC-1:0]                  row_retire_valid;
  logic        [        NUM_PC-1:0]                  row_retire_write;
  logic        [        NUM_PC-1:0][   NUM_VBAS-1:0] row_pending;
  logic        [        NUM_PC-1:0][   NUM_VBAS-1:0] row_owned;
  vba_state_e  [        NUM_PC-1:0][   NUM_VBAS-1:0] vba_state;
  logic        [        NUM_PC-1:0]                  token_valid;
  vba_t        [        NUM_PC-1:0]                  token_vba;
  logic        [        NUM_PC-1:0][   NUM_VBAS-1:0] col_held;
  logic        [        NUM_PC-1:0][   NUM_VBAS-1:0] vba_block;
  logic        [        NUM_PC-1:0]                  ref_shadow;
  logic        [        NUM_PC-1:0]                  ref_postpone_inc;
  logic        [        NUM_PC-1:0]                  ref_forced_inc;

  logic                                              ready;

  // Queued rows per pseudo-channel, for the block order at admission
  row_entry_t  [        NUM_PC-1:0][ROW_QUEUE_N-1:0] row_entry;

  // Round credits and waiting row reads per pseudo-channel, for the row
  // entries kept at admission
  row_credit_t [        NUM_PC-1:0][   NUM_REQS-1:0] row_credit;
  logic        [        NUM_PC-1:0][  NUM_PORTS-1:0] row_rd_wait;

  // Row reads between the ports and the row generators
  logic        [        NUM_PC-1:0][  NUM_PORTS-1:0] rsv_ok;
  logic        [        NUM_PC-1:0][  NUM_PORTS-1:0] promote;
  logic        [        NUM_PC-1:0][  NUM_PORTS-1:0] parked;
  logic        [        NUM_PC-1:0]                  rd_start_valid;
  port_t       [        NUM_PC-1:0]                  rd_start_port;
  burst_t      [        NUM_PC-1:0]                  rd_start_burst;

  // Maintenance requester
  logic                                              sw_phyctl_valid;
  logic                                              sw_phyctl_pc;
  phyctl_sel_e                                       sw_phyctl_sel;
  logic        [PHYCTL_INDEX_W-1:0]                  sw_phyctl_index;
  logic        [PHYCTL_VALUE_W-1:0]                  sw_phyctl_value;
  logic                                              init_done;
  logic                                              train_busy;
  logic                                              train_error;
  logic                                              res_req;
  logic        [               7:0]                  res_addr;
  logic        [              31:0]                  train_info;
  logic        [              31:0]                  res_data;
  logic                                              drift_update_inc;
  logic                                              drift_probe_inc;
  logic        [        NUM_PC-1:0]                  train_active;
  row_cmd_t    [        NUM_PC-1:0]                  mrs_cmd;
  logic        [        NUM_PC-1:0]                  mrs_grant;
  logic        [        NUM_PC-1:0]                  rd_inflight;
  logic        [        NUM_PC-1:0]                  wr_inflight;
  logic        [        NUM_PC-1:0][  NUM_BANKS-1:0] maint_bank_close;
  logic        [        NUM_PC-1:0][ NUM_PHASES-1:0] maint_hold_rd_next;
  logic        [        NUM_PC-1:0][ NUM_PHASES-1:0] maint_hold_wr_next;

  // ===========================================================================
  // APB bridge and registers
  // ===========================================================================
  cou_apb_cdc u_apb_cdc (
      .i_pclk     (i_pclk),
      .i_prst_n   (i_prst_n),
      .i_psel     (i_apb_psel),
      .i_penable  (i_apb_penable),
      .i_pwrite   (i_apb_pwrite),
      .i_paddr    (i_apb_paddr),
      .i_pwdata   (i_apb_pwdata),
      .o_prdata   (o_apb_prdata),
      .o_pready   (o_apb_pready),
      .o_pslverr  (o_apb_pslverr),
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .o_reg_req  (reg_req),
      .o_reg_write(reg_write),
      .o_reg_addr (reg_addr),
      .o_reg_wdata(reg_wdata),
      .i_reg_ack  (reg_ack),
      .i_reg_rdata(reg_rdata)
  );

  cou_regs u_regs (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_reg_req         (reg_req),
      .i_reg_write       (reg_write),
      .i_reg_addr        (reg_addr),
      .i_reg_wdata       (reg_wdata),
      .o_reg_ack         (reg_ack),
      .o_reg_rdata       (reg_rdata),
      .o_timing          (timing),
      .o_qos_cfg         (qos_cfg),
      .o_partition       (partition),
      .o_sched_cfg       (sched_cfg),
      .o_ecc_en          (ecc_en),
      .o_refresh_en      (refresh_en),
      .o_ref_cap         (ref_cap),
      .o_train_start     (train_start),
      .o_drift_period    (drift_period),
      .o_drift_budget    (drift_budget),
      .o_phyctl_valid    (sw_phyctl_valid),
      .o_phyctl_pc       (sw_phyctl_pc),
      .o_phyctl_sel      (sw_phyctl_sel),
      .o_phyctl_index    (sw_phyctl_index),
      .o_phyctl_value    (sw_phyctl_value),
      .i_ready           (ready),
      .i_init_done       (init_done),
      .i_train_busy      (train_busy),
      .i_train_error     (train_error),
      .i_train_info      (train_info),
      .i_ref_postpone_inc(ref_postpone_inc),
      .i_ref_forced_inc  (ref_forced_inc),
      .i_drift_update_inc(drift_update_inc),
      .i_drift_probe_inc (drift_probe_inc),
      .o_res_req         (res_req),
      .o_res_addr        (res_addr),
      .i_res_data        (res_data),
      .i_ecc_event       (ecc_event),
      .i_ecc_corr_inc    (ecc_corr_inc),
      .i_ecc_uncorr_inc  (ecc_uncorr_inc),
      .i_gate_error      (gate_error),
      .i_stat_rd_beat    (stat_rd_beat),
      .i_stat_wr_beat    (stat_wr_beat),
      .i_stat_rd_first   (stat_rd_first),
      .i_stat_rd_lat     (stat_rd_lat),
      .o_irq             (o_irq)
  );

  assign ready = &pc_ready;

  // ===========================================================================
  // AXI ports
  // ===========================================================================
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    cou_axi_port #(
        .PORT(p)
    ) u_axi_port (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_awvalid       (i_axi_awvalid[p]),
        .o_awready       (o_axi_awready[p]),
        .i_awid          (i_axi_awid[p]),
        .i_awaddr        (i_axi_awaddr[p]),
        .i_awlen         (i_axi_awlen[p]),
        .i_awsize        (i_axi_awsize[p]),
        .i_awburst       (i_axi_awburst[p]),
        .i_awuser        (i_axi_awuser[p]),
        .i_wvalid        (i_axi_wvalid[p]),
        .o_wready        (o_axi_wready[p]),
        .i_wdata         (i_axi_wdata[p]),
        .i_wstrb         (i_axi_wstrb[p]),
        .i_wlast         (i_axi_wlast[p]),
        .o_bvalid        (o_axi_bvalid[p]),
        .i_bready        (i_axi_bready[p]),
        .o_bid           (o_axi_bid[p]),
        .o_bresp         (o_axi_bresp[p]),
        .i_arvalid       (i_axi_arvalid[p]),
        .o_arready       (o_axi_arready[p]),
        .i_arid          (i_axi_arid[p]),
        .i_araddr        (i_axi_araddr[p]),
        .i_arlen         (i_axi_arlen[p]),
        .i_arsize        (i_axi_arsize[p]),
        .i_arburst       (i_axi_arburst[p]),
        .i_aruser        (i_axi_aruser[p]),
        .o_rvalid        (o_axi_rvalid[p]),
        .i_rready        (i_axi_rready[p]),
        .o_rid           (o_axi_rid[p]),
        .o_rdata         (o_axi_rdata[p]),
        .o_rresp         (o_axi_rresp[p]),
        .o_rlast         (o_axi_rlast[p]),
        .i_partition     (partition[p]),
        .o_req_valid     (port_req_valid[p]),
        .o_req           (port_req[p]),
        .i_req_grant     (port_req_grant[p]),
        .i_rd_start_valid(rd_start_valid),
        .i_rd_start_port (rd_start_port),
        .i_rd_start_burst(rd_start_burst),
        .o_rsv_ok        (port_rsv_ok[p]),
        .o_promote       (port_promote[p]),
        .i_parked        (parked),
        .o_parked        (port_parked[p]),
        .o_wb_valid      (port_wb_valid[p]),
        .o_wb_slot       (port_wb_slot[p]),
        .o_wb_data       (port_wb_data[p]),
        .o_wb_strb       (port_wb_strb[p]),
        .i_wb_ready      (port_wb_ready[p]),
        .i_wb_free_valid (port_wb_free_valid[p]),
        .i_wb_free_slot  (port_wb_free_slot[p]),
        .i_rb_valid      (port_rb_valid[p]),
        .i_rb_slot       (port_rb_slot[p]),
        .i_rb_data       (port_rb_data[p]),
        .i_rb_err        (port_rb_err[p]),
        .o_stat_rd_first (stat_rd_first[p]),
        .o_stat_rd_lat   (stat_rd_lat[p])
    );

    assign stat_rd_beat[p] = o_axi_rvalid[p] && i_axi_rready[p];
    assign stat_wr_beat[p] = i_axi_wvalid[p] && o_axi_wready[p];
  end

  // ===========================================================================
  // Crossbar between ports and pseudo-channels
  // ===========================================================================
  for (genvar pc = 0; pc < NUM_PC; pc++) begin : g_xbar
    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_xbar_port
      // Requests and write data
      assign arb_req_valid[pc][p] = port_req_valid[p][pc];
      assign arb_req[pc][p] = port_req[p][pc];
      assign port_req_grant[p][pc] = arb_req_grant[pc][p];

      // Return-space flags toward the row generator and the other ports
      assign rsv_ok[pc][p] = port_rsv_ok[p][pc];
      assign promote[pc][p] = port_promote[p][pc];
      assign parked[pc][p] = port_parked[p][pc];
      assign wb_wr_valid[pc][p] = port_wb_valid[p][pc];
      assign wb_wr_slot[pc][p] = port_wb_slot[p][pc];
      assign wb_wr_data[pc][p] = port_wb_data[p][pc];
      assign wb_wr_strb[pc][p] = port_wb_strb[p][pc];
      assign port_wb_ready[p][pc] = wb_wr_ready[pc][p];

      // Write-buffer slot release, by owning region
      assign port_wb_free_valid[p][pc] = wb_free_valid[pc]
                                      && (wb_free_slot[pc][WB_SLOT_W-1:WB_OFFSET_W] == p);
      assign port_wb_free_slot[p][pc] = wb_free_slot[pc];

      // Read data, by owning port
      assign port_rb_valid[p][pc] = rb_valid[pc] && (rb_port[pc] == req_id_t'(p));
      assign port_rb_slot[p][pc] = rb_slot[pc];
      assign port_rb_data[p][pc] = rb_data[pc];
      assign port_rb_err[p][pc] = rb_err[pc];
    end

  end

  // ===========================================================================
  // Admission
  // ===========================================================================
  cou_qos u_qos (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (qos_cfg),
      .i_admit_en        (ready),
      .i_train_active    (|train_active),
      .i_req_valid       (arb_req_valid),
      .i_req             (arb_req),
      .o_req_grant       (arb_req_grant),
      .o_adm_valid       (adm_valid),
      .o_adm             (adm),
      .i_rd_retire_valid (rd_retire_valid),
      .i_rd_retire_src   (rd_retire_src),
      .i_wr_retire_valid (wr_retire_valid),
      .i_wr_retire_src   (wr_retire_src),
      .i_row_retire_valid(row_retire_valid),
      .i_row_retire_write(row_retire_write),
      .i_vba_state       (vba_state),
      .i_token_valid     (token_valid),
      .i_token_vba       (token_vba),
      .i_entry           (row_entry),
      .i_row_credit      (row_credit),
      .i_row_rd_wait     (row_rd_wait),
      .i_vba_block       (vba_block),
      .o_col_held        (col_held)
  );

  // ===========================================================================
  // Maintenance requester, training and drift tracking
  // ===========================================================================
  logic      [NUM_PC-1:0] maint_req_valid;
  req_t      [NUM_PC-1:0] maint_req;
  logic      [NUM_PC-1:0] maint_req_grant;
  logic      [NUM_PC-1:0] maint_wb_valid;
  wb_slot_t  [NUM_PC-1:0] maint_wb_slot;
  axi_data_t [NUM_PC-1:0] maint_wb_data;
  axi_strb_t [NUM_PC-1:0] maint_wb_strb;
  logic      [NUM_PC-1:0] maint_wb_ready;

  for (genvar pc = 0; pc < NUM_PC; pc++) begin : g_maint_xbar
    assign arb_req_valid[pc][MAINT_REQ] = maint_req_valid[pc];
    assign arb_req[pc][MAINT_REQ]       = maint_req[pc];
    assign maint_req_grant[pc]          = arb_req_grant[pc][MAINT_REQ];
    assign wb_wr_valid[pc][MAINT_REQ]   = maint_wb_valid[pc];
    assign wb_wr_slot[pc][MAINT_REQ]    = maint_wb_slot[pc];
    assign wb_wr_data[pc][MAINT_REQ]    = maint_wb_data[pc];
    assign wb_wr_strb[pc][MAINT_REQ]    = maint_wb_strb[pc];
    assign maint_wb_ready[pc]           = wb_wr_ready[pc][MAINT_REQ];
  end

  // A burst stays in flight for the drift tracker through its capture or
  // launch cycle, because a PHY control update applies the cycle after it is
  // presented and a write launched in phase 1 runs into the next cycle.
  logic [NUM_PC-1:0] rd_inflight_r;
  logic [NUM_PC-1:0] wr_inflight_r;
  logic [NUM_PC-1:0] rd_burst;
  logic [NUM_PC-1:0] wr_burst;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_inflight_r <= '0;
      wr_inflight_r <= '0;
    end else begin
      rd_inflight_r <= rd_inflight;
      wr_inflight_r <= wr_inflight;
    end
  end

  assign rd_burst = rd_inflight | rd_inflight_r;
  assign wr_burst = wr_inflight | wr_inflight_r;

  cou_maint u_maint (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_train_start     (train_start),
      .i_ready           (ready),
      .i_drift_period    (drift_period),
      .i_drift_budget    (drift_budget),
      .i_col_pending     (col_pending),
      .i_row_owned       (row_owned),
      .i_rd_inflight     (rd_burst),
      .i_wr_inflight     (wr_burst),
      .i_shadow          (ref_shadow),
      .o_req_valid       (maint_req_valid),
      .o_req             (maint_req),
      .i_req_grant       (maint_req_grant),
      .o_train_active    (train_active),
      .o_wb_valid        (maint_wb_valid),
      .o_wb_slot         (maint_wb_slot),
      .o_wb_data         (maint_wb_data),
      .o_wb_strb         (maint_wb_strb),
      .i_wb_ready        (maint_wb_ready),
      .i_wb_free_valid   (wb_free_valid),
      .i_wb_free_slot    (wb_free_slot),
      .i_maint_valid     (maint_valid),
      .i_maint_data      (maint_data),
      .i_maint_slot      (rb_slot),
      .i_rl              (timing.rl),
      .i_wl              (timing.wl),
      .i_rtw             (timing.t_rtw),
      .i_wtr             (timing.t_wtr),
      .i_cmd_valid       (o_phy_cmd_valid),
      .i_cmd_kind        (o_phy_cmd_kind),
      .o_hold_rd_next    (maint_hold_rd_next),
      .o_hold_wr_next    (maint_hold_wr_next),
      .o_mrs_cmd         (mrs_cmd),
      .i_mrs_grant       (mrs_grant),
      .o_bank_close      (maint_bank_close),
      .i_sw_phyctl_valid (sw_phyctl_valid),
      .i_sw_phyctl_pc    (sw_phyctl_pc),
      .i_sw_phyctl_sel   (sw_phyctl_sel),
      .i_sw_phyctl_index (sw_phyctl_index),
      .i_sw_phyctl_value (sw_phyctl_value),
      .o_phyctl_valid    (o_phyctl_valid),
      .o_phyctl_pc       (o_phyctl_pc),
      .o_phyctl_sel      (o_phyctl_sel),
      .o_phyctl_index    (o_phyctl_index),
      .o_phyctl_value    (o_phyctl_value),
      .o_init_done       (init_done),
      .o_train_busy      (train_busy),
      .o_train_error     (train_error),
      .o_train_info      (train_info),
      .i_res_req         (res_req),
      .i_res_addr        (res_addr),
      .o_res_data        (res_data),
      .o_drift_update_inc(drift_update_inc),
      .o_drift_probe_inc (drift_probe_inc)
  );

  // ===========================================================================
  // Pseudo-channel back ends
  // ===========================================================================
  // Queued rows per VBA, read only by the coverage monitors since training
  // waits for owned VBAs alone
  logic unused_row_pending;
  assign unused_row_pending = ^row_pending;

  for (genvar pc = 0; pc < NUM_PC; pc++) begin : g_pc
    cou_hbmc_pc #(
        .PC(pc)
    ) u_pc (
        .i_clk             (i_clk),
        .i_rst_n           (i_rst_n),
        .i_timing          (timing),
        .i_sched_cfg       (sched_cfg),
        .i_weight          (qos_cfg.weight),
        .i_row_age         (qos_cfg.row_age),
        .i_ecc_en          (ecc_en),
        .i_refresh_en      (refresh_en),
        .i_ref_cap         (ref_cap),
        .i_adm_valid       (adm_valid[pc]),
        .i_adm             (adm[pc]),
        .i_col_held        (col_held[pc]),
        .i_train_busy      (train_busy),
        .o_rd_retire_valid (rd_retire_valid[pc]),
        .o_rd_retire_src   (rd_retire_src[pc]),
        .o_wr_retire_valid (wr_retire_valid[pc]),
        .o_wr_retire_src   (wr_retire_src[pc]),
        .o_row_retire_valid(row_retire_valid[pc]),
        .o_row_retire_write(row_retire_write[pc]),
        .o_col_pending     (col_pending[pc]),
        .o_row_pending     (row_pending[pc]),
        .o_row_owned       (row_owned[pc]),
        .o_vba_block       (vba_block[pc]),
        .o_ready           (pc_ready[pc]),
        .o_vba_state       (vba_state[pc]),
        .o_token_valid     (token_valid[pc]),
        .o_token_vba       (token_vba[pc]),
        .o_entry           (row_entry[pc]),
        .o_row_credit      (row_credit[pc]),
        .o_row_rd_wait     (row_rd_wait[pc]),
        .i_rsv_ok          (rsv_ok[pc]),
        .i_promote         (promote[pc]),
        .o_rd_start_valid  (rd_start_valid[pc]),
        .o_rd_start_port   (rd_start_port[pc]),
        .o_rd_start_burst  (rd_start_burst[pc]),
        .i_wb_valid        (wb_wr_valid[pc]),
        .i_wb_slot         (wb_wr_slot[pc]),
        .i_wb_data         (wb_wr_data[pc]),
        .i_wb_strb         (wb_wr_strb[pc]),
        .o_wb_ready        (wb_wr_ready[pc]),
        .o_wb_free_valid   (wb_free_valid[pc]),
        .o_wb_free_slot    (wb_free_slot[pc]),
        .o_rb_valid        (rb_valid[pc]),
        .o_rb_port         (rb_port[pc]),
        .o_rb_slot         (rb_slot[pc]),
        .o_rb_data         (rb_data[pc]),
        .o_rb_err          (rb_err[pc]),
        .i_mrs_cmd         (mrs_cmd[pc]),
        .o_mrs_grant       (mrs_grant[pc]),
        .i_maint_bank_close(maint_bank_close[pc]),
        .i_hold_rd_next    (maint_hold_rd_next[pc]),
        .i_hold_wr_next    (maint_hold_wr_next[pc]),
        .o_maint_valid     (maint_valid[pc]),
        .o_maint_data      (maint_data[pc]),
        .o_rd_inflight     (rd_inflight[pc]),
        .o_wr_inflight     (wr_inflight[pc]),
        .o_ref_shadow      (ref_shadow[pc]),
        .o_ecc_event       (ecc_event[pc]),
        .o_ecc_corr_inc    (ecc_corr_inc[pc]),
        .o_ecc_uncorr_inc  (ecc_uncorr_inc[pc]),
        .o_gate_error      (gate_error[pc]),
        .o_ref_postpone_inc(ref_postpone_inc[pc]),
        .o_ref_forced_inc  (ref_forced_inc[pc]),
        .o_phy_cmd_valid   (o_phy_cmd_valid[pc]),
        .o_phy_cmd_kind    (o_phy_cmd_kind[pc]),
        .o_phy_cmd_bank    (o_phy_cmd_bank[pc]),
        .o_phy_cmd_row     (o_phy_cmd_row[pc]),
        .o_phy_cmd_col     (o_phy_cmd_col[pc]),
        .o_phy_cmd_probe   (o_phy_cmd_probe[pc]),
        .o_phy_wdata_valid (o_phy_wdata_valid[pc]),
        .o_phy_wdata_phase (o_phy_wdata_phase[pc]),
        .o_phy_wdata       (o_phy_wdata[pc]),
        .o_phy_wmask       (o_phy_wmask[pc]),
        .i_phy_rdata_valid (i_phy_rdata_valid[pc]),
        .i_phy_rdata       (i_phy_rdata[pc])
    );
  end

endmodule
