// =============================================================================
// cou_regs.sv : configuration, status and counter registers
// =============================================================================

module cou_regs
  import cou_pkg::*;
  import cou_regs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Register access from the APB bridge
    input  logic                  i_reg_req,
    input  logic                  i_reg_write,
    input  logic [APB_ADDR_W-1:0] i_reg_addr,
    input  logic [APB_DATA_W-1:0] i_reg_wdata,
    output logic                  o_reg_ack,
    output logic [APB_DATA_W-1:0] o_reg_rdata,

    // Configuration
    output timing_t                         o_timing,
    output qos_cfg_t                        o_qos_cfg,
    output partition_t [     NUM_PORTS-1:0] o_partition,
    output sched_cfg_t                      o_sched_cfg,
    output logic                            o_ecc_en,
    output logic                            o_refresh_en,
    output logic       [     REF_CAP_W-1:0] o_ref_cap,
    output logic                            o_train_start,
    output logic       [DRIFT_PERIOD_W-1:0] o_drift_period,
    output logic       [DRIFT_BUDGET_W-1:0] o_drift_budget,

    // PHY control from software
    output logic                             o_phyctl_valid,
    output logic                             o_phyctl_pc,
    output phyctl_sel_e                      o_phyctl_sel,
    output logic        [PHYCTL_INDEX_W-1:0] o_phyctl_index,
    output logic        [PHYCTL_VALUE_W-1:0] o_phyctl_value,

    // Status
    input logic                             i_ready,
    input logic                             i_init_done,
    input logic                             i_train_busy,
    input logic                             i_train_error,
    input logic       [APB_DATA_W-1:0]      i_train_info,
    input ecc_event_t [    NUM_PC-1:0]      i_ecc_event,
    input logic       [    NUM_PC-1:0][3:0] i_ecc_corr_inc,
    input logic       [    NUM_PC-1:0][3:0] i_ecc_uncorr_inc,
    input logic       [    NUM_PC-1:0]      i_gate_error,

    // Port statistics
    input logic [NUM_PORTS-1:0]            i_stat_rd_beat,
    input logic [NUM_PORTS-1:0]            i_stat_wr_beat,
    input logic [NUM_PORTS-1:0]            i_stat_rd_first,
    input logic [NUM_PORTS-1:0][LAT_W-1:0] i_stat_rd_lat,

    // Refresh and drift events
    input logic [NUM_PC-1:0] i_ref_postpone_inc,
    input logic [NUM_PC-1:0] i_ref_forced_inc,
    input logic              i_drift_update_inc,
    input logic              i_drift_probe_inc,

    // Training result window
    output logic                     o_res_req,
    output logic [RESULT_ADDR_W-1:0] o_res_addr,
    input  logic [   APB_DATA_W-1:0] i_res_data,

    output logic o_irq
);

  // Access protocol: i_reg_req is a one-cycle pulse carrying i_reg_write,
  // i_reg_addr and i_reg_wdata, which are registered before the decode. A
  // write takes effect at the end of the cycle after the request. o_reg_ack
  // is high two cycles after the request, with o_reg_rdata (0 for a write),
  // or three cycles after it for a TRAIN_RESULT read.

  // ===========================================================================
  // Signals
  // ===========================================================================
  logic                                                        req_r;
  logic                                                        write_r;
  logic      [APB_ADDR_W-1:0]                                  addr_r;
  logic      [APB_DATA_W-1:0]                                  wdata_r;
  logic                                                        result_req_r;
  reg_word_t                                                   req_word;
  logic                                                        req_result;
  logic                                                        ack_due;
  reg_word_t                                                   word;
  logic                                                        wr_en;
  logic                                                        rd_en;
  logic                                                        unused_byte_addr;
  logic      [APB_DATA_W-1:0]                                  cfg_rdata;
  logic      [APB_DATA_W-1:0]                                  status_rdata;
  logic      [ NUM_PORTS-1:0][NUM_PORT_STATS-1:0]              stat_clr;
  logic      [ NUM_PORTS-1:0][NUM_PORT_STATS-1:0][COUNT_W-1:0] stat_value;
  logic                                                        ack_r;
  logic                                                        result_r;
  logic      [APB_DATA_W-1:0]                                  rdata_r;
  logic      [APB_DATA_W-1:0]                                  rdata_nxt;

  // ===========================================================================
  // Request register
  // ===========================================================================
  // The request is registered so that no path runs from the bridge through
  // this unit to the training engine. A request that the bridge presents in
  // the first cycle of a core reset is dropped by the reset of req_r. The
  // training result request is decoded ahead of the register.
  assign req_word   = i_reg_addr[APB_ADDR_W-1:2];
  assign req_result = !i_reg_write && in_block(req_word, A_TRAIN_RESULT, NUM_TRAIN_RESULTS);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_r        <= 1'b0;
      write_r      <= 1'b0;
      addr_r       <= '0;
      result_req_r <= 1'b0;
    end else begin
      req_r        <= i_reg_req;
      result_req_r <= i_reg_req && req_result;
      if (i_reg_req) begin
        write_r <= i_reg_write;
        addr_r  <= i_reg_addr;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_reg_req) begin
      wdata_r <= i_reg_wdata;
    end
  end

  // ===========================================================================
  // Access decode
  // ===========================================================================
  assign word = addr_r[APB_ADDR_W-1:2];
  assign wr_en = req_r && write_r;
  assign rd_en = req_r && !write_r;

  // Byte offset within a word is ignored
  assign unused_byte_addr = ^addr_r[1:0];

  // ===========================================================================
  // Configuration
  // ===========================================================================
  cou_regs_cfg u_cfg (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_wr_en       (wr_en),
      .i_rd_en       (rd_en),
      .i_word        (word),
      .i_wdata       (wdata_r),
      .o_rdata       (cfg_rdata),
      .o_timing      (o_timing),
      .o_qos_cfg     (o_qos_cfg),
      .o_partition   (o_partition),
      .o_sched_cfg   (o_sched_cfg),
      .o_ecc_en      (o_ecc_en),
      .o_refresh_en  (o_refresh_en),
      .o_ref_cap     (o_ref_cap),
      .o_train_start (o_train_start),
      .o_drift_period(o_drift_period),
      .o_drift_budget(o_drift_budget),
      .o_phyctl_valid(o_phyctl_valid),
      .o_phyctl_pc   (o_phyctl_pc),
      .o_phyctl_sel  (o_phyctl_sel),
      .o_phyctl_index(o_phyctl_index),
      .o_phyctl_value(o_phyctl_value)
  );

  // ===========================================================================
  // Status, interrupts and counters
  // ===========================================================================
  cou_regs_status u_status (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_wr_en           (wr_en),
      .i_rd_en           (rd_en),
      .i_word            (word),
      .i_wdata           (wdata_r),
      .o_rdata           (status_rdata),
      .i_ready           (i_ready),
      .i_init_done       (i_init_done),
      .i_train_busy      (i_train_busy),
      .i_train_error     (i_train_error),
      .i_train_info      (i_train_info),
      .i_ecc_event       (i_ecc_event),
      .i_ecc_corr_inc    (i_ecc_corr_inc),
      .i_ecc_uncorr_inc  (i_ecc_uncorr_inc),
      .i_gate_error      (i_gate_error),
      .i_ref_postpone_inc(i_ref_postpone_inc),
      .i_ref_forced_inc  (i_ref_forced_inc),
      .i_drift_update_inc(i_drift_update_inc),
      .i_drift_probe_inc (i_drift_probe_inc),
      .o_irq             (o_irq)
  );

  // ===========================================================================
  // Port statistics
  // ===========================================================================
  always_comb begin
    stat_clr = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int s = 0; s < NUM_PORT_STATS; s++) begin
        stat_clr[p][s] = wr_en && (int'(word) == A_PORT_STATS + STATS_STRIDE * p + s);
      end
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_stats
    cou_regs_port_stats u_stats (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_rd_beat      (i_stat_rd_beat[p]),
        .i_wr_beat      (i_stat_wr_beat[p]),
        .i_rd_first     (i_stat_rd_first[p]),
        .i_rd_lat       (i_stat_rd_lat[p]),
        .i_clr_rd_beats (stat_clr[p][0]),
        .i_clr_wr_beats (stat_clr[p][1]),
        .i_clr_rd_bursts(stat_clr[p][2]),
        .i_clr_lat_sum  (stat_clr[p][3]),
        .i_clr_lat_max  (stat_clr[p][4]),
        .o_rd_beats     (stat_value[p][0]),
        .o_wr_beats     (stat_value[p][1]),
        .o_rd_bursts    (stat_value[p][2]),
        .o_lat_sum      (stat_value[p][3]),
        .o_lat_max      (stat_value[p][4])
    );
  end

  // ===========================================================================
  // Training result window
  // ===========================================================================
  // The training engine returns the word in the cycle after its request,
  // and the word is registered in rdata_r, so a result read is acknowledged
  // a cycle later than the other accesses.
  assign o_res_req  = result_req_r;
  assign o_res_addr = RESULT_ADDR_W'(int'(word) - A_TRAIN_RESULT);

  // ===========================================================================
  // Read data
  // ===========================================================================
  always_comb begin
    rdata_nxt = cfg_rdata | status_rdata;
    if (rd_en && (int'(word) == A_ID)) begin
      rdata_nxt = ID_VALUE;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int s = 0; s < NUM_PORT_STATS; s++) begin
        if (rd_en && (int'(word) == A_PORT_STATS + STATS_STRIDE * p + s)) begin
          rdata_nxt = stat_value[p][s];
        end
      end
    end
  end

  assign ack_due = (req_r && !result_req_r) || result_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ack_r    <= 1'b0;
      result_r <= 1'b0;
      rdata_r  <= '0;
    end else begin
      ack_r    <= ack_due;
      result_r <= result_req_r;
      rdata_r  <= result_r ? i_res_data : rdata_nxt;
    end
  end

  assign o_reg_ack   = ack_r;
  assign o_reg_rdata = rdata_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // One acknowledge per request, two cycles later, or three for a result
  a_req_registered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_reg_req |=> req_r);

  a_ack_follows_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_r && !result_req_r |=> o_reg_ack);

  a_ack_follows_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) result_r |=> o_reg_ack);

  a_ack_only_after_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_reg_ack |-> $past(ack_due));

  // One access at a time
  a_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_r || result_r |-> !i_reg_req);

  // The sub-blocks answer disjoint addresses
  a_rdata_disjoint :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (cfg_rdata & status_rdata) == '0);

  a_result_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_res_req |-> rd_en && (cfg_rdata == '0) && (status_rdata == '0));
`endif

endmodule
