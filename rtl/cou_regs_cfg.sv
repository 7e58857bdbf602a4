// =============================================================================
// cou_regs_cfg.sv : configuration registers and their read-back
// =============================================================================

module cou_regs_cfg
  import cou_pkg::*;
  import cou_regs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Decoded access
    input  logic                       i_wr_en,
    input  logic                       i_rd_en,
    input  reg_word_t                  i_word,
    input  logic      [APB_DATA_W-1:0] i_wdata,
    output logic      [APB_DATA_W-1:0] o_rdata,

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
    output logic        [PHYCTL_VALUE_W-1:0] o_phyctl_value
);

  // ===========================================================================
  // Reset values
  // ===========================================================================
  localparam logic [WEIGHT_W-1:0] RESET_WEIGHT = 8'd1;
  localparam logic [QUANTUM_W-1:0] RESET_QUANTUM = 8'd64;
  localparam logic [DEFICIT_W-1:0] RESET_DEFICIT_CAP = 16'd1024;
  localparam logic [AGE_W-1:0] RESET_AGE_CAP = 12'd1024;
  localparam logic [AGE_W-1:0] RESET_ROW_AGE = 12'd512;
  localparam logic [RESV_RD_W-1:0] RESET_RESV_RD_PORT = 6'd8;
  localparam logic [RESV_WR_W-1:0] RESET_RESV_WR_PORT = 5'd4;
  localparam logic [RESV_RD_W-1:0] RESET_RESV_RD_MNT = 6'd4;
  localparam logic [RESV_WR_W-1:0] RESET_RESV_WR_MNT = 5'd4;
  localparam logic [WMARK_W-1:0] RESET_WR_HIGH = 6'd24;
  localparam logic [WMARK_W-1:0] RESET_WR_LOW = 6'd8;
  localparam logic [AGE_W-1:0] RESET_WR_AGE_CAP = 12'd256;
  localparam logic [HITCAP_W-1:0] RESET_HIT_CAP = 6'd16;
  localparam logic [REF_CAP_W-1:0] RESET_REF_CAP = 4'd4;
  localparam logic [DRIFT_PERIOD_W-1:0] RESET_DRIFT_PERIOD = 24'd2800;
  localparam logic [DRIFT_BUDGET_W-1:0] RESET_DRIFT_BUDGET = 16'd32;

  localparam partition_t RESET_PARTITION = '{pc_mask: 2'b11, bank_lo: 4'd0, bank_hi: 4'd15};

  // ===========================================================================
  // Signals
  // ===========================================================================
  logic                             ecc_en_r;
  logic                             ecc_en_nxt;
  logic                             refresh_en_r;
  logic                             refresh_en_nxt;
  logic                             train_start_r;
  logic                             train_start_nxt;

  logic                             phyctl_valid_r;
  logic                             phyctl_valid_nxt;
  logic                             phyctl_pc_r;
  logic                             phyctl_pc_nxt;
  phyctl_sel_e                      phyctl_sel_r;
  phyctl_sel_e                      phyctl_sel_nxt;
  logic        [PHYCTL_INDEX_W-1:0] phyctl_index_r;
  logic        [PHYCTL_INDEX_W-1:0] phyctl_index_nxt;
  logic        [PHYCTL_VALUE_W-1:0] phyctl_value_r;
  logic        [PHYCTL_VALUE_W-1:0] phyctl_value_nxt;

  timing_t                          timing_r;
  timing_t                          timing_nxt;
  qos_cfg_t                         qos_cfg_r;
  qos_cfg_t                         qos_cfg_nxt;
  partition_t  [     NUM_PORTS-1:0] partition_r;
  partition_t  [     NUM_PORTS-1:0] partition_nxt;
  sched_cfg_t                       sched_cfg_r;
  sched_cfg_t                       sched_cfg_nxt;
  logic        [     REF_CAP_W-1:0] ref_cap_r;
  logic        [     REF_CAP_W-1:0] ref_cap_nxt;
  logic        [DRIFT_PERIOD_W-1:0] drift_period_r;
  logic        [DRIFT_PERIOD_W-1:0] drift_period_nxt;
  logic        [DRIFT_BUDGET_W-1:0] drift_budget_r;
  logic        [DRIFT_BUDGET_W-1:0] drift_budget_nxt;

  // ===========================================================================
  // Timing table fields
  // ===========================================================================
  function automatic logic [APB_DATA_W-1:0] timing_read(timing_t t, int k);
    logic [APB_DATA_W-1:0] value;
    unique case (k)
      0:       value = APB_DATA_W'(t.t_rrds);
      1:       value = APB_DATA_W'(t.t_rrdl);
      2:       value = APB_DATA_W'(t.t_ccds);
      3:       value = APB_DATA_W'(t.t_ccdl);
      4:       value = APB_DATA_W'(t.t_rc);
      5:       value = APB_DATA_W'(t.t_rcdrd);
      6:       value = APB_DATA_W'(t.t_rcdwr);
      7:       value = APB_DATA_W'(t.t_ras);
      8:       value = APB_DATA_W'(t.t_rp);
      9:       value = APB_DATA_W'(t.t_rtp);
      10:      value = APB_DATA_W'(t.t_wr);
      11:      value = APB_DATA_W'(t.t_rfcpb);
      12:      value = APB_DATA_W'(t.t_rrefd);
      13:      value = APB_DATA_W'(t.t_faw);
      14:      value = APB_DATA_W'(t.t_rtw);
      15:      value = APB_DATA_W'(t.t_wtr);
      16:      value = APB_DATA_W'(t.t_r2rs);
      17:      value = APB_DATA_W'(t.t_w2ws);
      18:      value = APB_DATA_W'(t.t_refipb);
      19:      value = APB_DATA_W'(t.rl);
      20:      value = APB_DATA_W'(t.wl);
      21:      value = APB_DATA_W'(t.rd_lat);
      default: value = '0;
    endcase
    return value;
  endfunction

  function automatic timing_t timing_write(timing_t t, int k, logic [TIMING_W-1:0] data);
    timing_t value;
    value = t;
    unique case (k)
      0:       value.t_rrds = data[SHORT_T_W-1:0];
      1:       value.t_rrdl = data[SHORT_T_W-1:0];
      2:       value.t_ccds = data[SHORT_T_W-1:0];
      3:       value.t_ccdl = data[SHORT_T_W-1:0];
      4:       value.t_rc = data[SHORT_T_W-1:0];
      5:       value.t_rcdrd = data[SHORT_T_W-1:0];
      6:       value.t_rcdwr = data[SHORT_T_W-1:0];
      7:       value.t_ras = data[SHORT_T_W-1:0];
      8:       value.t_rp = data[SHORT_T_W-1:0];
      9:       value.t_rtp = data[SHORT_T_W-1:0];
      10:      value.t_wr = data[SHORT_T_W-1:0];
      11:      value.t_rfcpb = data[TIMING_W-1:0];
      12:      value.t_rrefd = data[SHORT_T_W-1:0];
      13:      value.t_faw = data[SHORT_T_W-1:0];
      14:      value.t_rtw = data[SHORT_T_W-1:0];
      15:      value.t_wtr = data[SHORT_T_W-1:0];
      16:      value.t_r2rs = data[SHORT_T_W-1:0];
      17:      value.t_w2ws = data[SHORT_T_W-1:0];
      18:      value.t_refipb = data[TIMING_W-1:0];
      19:      value.rl = data[SHORT_T_W-1:0];
      20:      value.wl = data[SHORT_T_W-1:0];
      21:      value.rd_lat = data[RDLAT_W-1:0];
      default: value = t;
    endcase
    return value;
  endfunction

  // ===========================================================================
  // Register writes
  // ===========================================================================
  always_comb begin
    ecc_en_nxt       = ecc_en_r;
    refresh_en_nxt   = refresh_en_r;
    train_start_nxt  = 1'b0;
    phyctl_valid_nxt = 1'b0;
    phyctl_pc_nxt    = phyctl_pc_r;
    phyctl_sel_nxt   = phyctl_sel_r;
    phyctl_index_nxt = phyctl_index_r;
    phyctl_value_nxt = phyctl_value_r;
    timing_nxt       = timing_r;
    qos_cfg_nxt      = qos_cfg_r;
    partition_nxt    = partition_r;
    sched_cfg_nxt    = sched_cfg_r;
    ref_cap_nxt      = ref_cap_r;
    drift_period_nxt = drift_period_r;
    drift_budget_nxt = drift_budget_r;

    if (i_wr_en) begin
      if (int'(i_word) == A_CTRL) begin
        ecc_en_nxt      = i_wdata[CTRL_ECC_EN];
        refresh_en_nxt  = i_wdata[CTRL_REFRESH_EN];
        train_start_nxt = i_wdata[CTRL_TRAIN_START];
      end
      if (int'(i_word) == A_PHY_CTL) begin
        phyctl_valid_nxt = 1'b1;
        phyctl_sel_nxt   = phyctl_sel_e'(i_wdata[2:0]);
        phyctl_pc_nxt    = i_wdata[3];
        phyctl_index_nxt = i_wdata[4+:PHYCTL_INDEX_W];
        phyctl_value_nxt = i_wdata[16+:PHYCTL_VALUE_W];
      end
      if (in_block(i_word, A_TIMING, NUM_TIMING_REGS)) begin
        timing_nxt = timing_write(timing_r, int'(i_word) - A_TIMING, i_wdata[TIMING_W-1:0]);
      end
      for (int r = 0; r < NUM_REQS; r++) begin
        if (int'(i_word) == A_QOS_WEIGHT + r) begin
          qos_cfg_nxt.weight[r] = i_wdata[WEIGHT_W-1:0];
        end
        if (int'(i_word) == A_QOS_RESERVE + r) begin
          qos_cfg_nxt.resv_rd[r] = i_wdata[RESV_RD_W-1:0];
          qos_cfg_nxt.resv_wr[r] = i_wdata[8+:RESV_WR_W];
        end
      end
      if (int'(i_word) == A_QOS_QUANTUM) begin
        qos_cfg_nxt.quantum = i_wdata[QUANTUM_W-1:0];
      end
      if (int'(i_word) == A_QOS_DEF_CAP) begin
        qos_cfg_nxt.deficit_cap = i_wdata[DEFICIT_W-1:0];
      end
      if (int'(i_word) == A_QOS_AGE_CAP) begin
        qos_cfg_nxt.age_cap = i_wdata[AGE_W-1:0];
      end
      if (int'(i_word) == A_ROW_AGE) begin
        qos_cfg_nxt.row_age = i_wdata[AGE_W-1:0];
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (int'(i_word) == A_PARTITION + p) begin
          partition_nxt[p].pc_mask = i_wdata[NUM_PC-1:0];
          partition_nxt[p].bank_lo = i_wdata[8+:BANK_W];
          partition_nxt[p].bank_hi = i_wdata[12+:BANK_W];
        end
      end
      if (int'(i_word) == A_WR_WATERMARK) begin
        sched_cfg_nxt.wr_high = i_wdata[WMARK_W-1:0];
        sched_cfg_nxt.wr_low  = i_wdata[8+:WMARK_W];
      end
      if (int'(i_word) == A_WR_AGE_CAP) begin
        sched_cfg_nxt.wr_age_cap = i_wdata[AGE_W-1:0];
      end
      if (int'(i_word) == A_HIT_CAP) begin
        sched_cfg_nxt.hit_cap = i_wdata[HITCAP_W-1:0];
      end
      if (int'(i_word) == A_REF_CTRL) begin
        ref_cap_nxt = i_wdata[REF_CAP_W-1:0];
      end
      if (int'(i_word) == A_DRIFT_PERIOD) begin
        drift_period_nxt = i_wdata[DRIFT_PERIOD_W-1:0];
      end
      if (int'(i_word) == A_DRIFT_BUDGET) begin
        drift_budget_nxt = i_wdata[DRIFT_BUDGET_W-1:0];
      end
    end
  end

  // ===========================================================================
  // Read-back
  // ===========================================================================
  always_comb begin
    o_rdata = '0;
    if (i_rd_en) begin
      if (int'(i_word) == A_CTRL) begin
        o_rdata[CTRL_ECC_EN]     = ecc_en_r;
        o_rdata[CTRL_REFRESH_EN] = refresh_en_r;
      end
      if (in_block(i_word, A_TIMING, NUM_TIMING_REGS)) begin
        o_rdata = timing_read(timing_r, int'(i_word) - A_TIMING);
      end
      for (int r = 0; r < NUM_REQS; r++) begin
        if (int'(i_word) == A_QOS_WEIGHT + r) begin
          o_rdata[WEIGHT_W-1:0] = qos_cfg_r.weight[r];
        end
        if (int'(i_word) == A_QOS_RESERVE + r) begin
          o_rdata[RESV_RD_W-1:0] = qos_cfg_r.resv_rd[r];
          o_rdata[8+:RESV_WR_W]  = qos_cfg_r.resv_wr[r];
        end
      end
      if (int'(i_word) == A_QOS_QUANTUM) begin
        o_rdata[QUANTUM_W-1:0] = qos_cfg_r.quantum;
      end
      if (int'(i_word) == A_QOS_DEF_CAP) begin
        o_rdata[DEFICIT_W-1:0] = qos_cfg_r.deficit_cap;
      end
      if (int'(i_word) == A_QOS_AGE_CAP) begin
        o_rdata[AGE_W-1:0] = qos_cfg_r.age_cap;
      end
      if (int'(i_word) == A_ROW_AGE) begin
        o_rdata[AGE_W-1:0] = qos_cfg_r.row_age;
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (int'(i_word) == A_PARTITION + p) begin
          o_rdata[NUM_PC-1:0] = partition_r[p].pc_mask;
          o_rdata[8+:BANK_W]  = partition_r[p].bank_lo;
          o_rdata[12+:BANK_W] = partition_r[p].bank_hi;
        end
      end
      if (int'(i_word) == A_WR_WATERMARK) begin
        o_rdata[WMARK_W-1:0] = sched_cfg_r.wr_high;
        o_rdata[8+:WMARK_W]  = sched_cfg_r.wr_low;
      end
      if (int'(i_word) == A_WR_AGE_CAP) begin
        o_rdata[AGE_W-1:0] = sched_cfg_r.wr_age_cap;
      end
      if (int'(i_word) == A_HIT_CAP) begin
        o_rdata[HITCAP_W-1:0] = sched_cfg_r.hit_cap;
      end
      if (int'(i_word) == A_REF_CTRL) begin
        o_rdata[REF_CAP_W-1:0] = ref_cap_r;
      end
      if (int'(i_word) == A_DRIFT_PERIOD) begin
        o_rdata[DRIFT_PERIOD_W-1:0] = drift_period_r;
      end
      if (int'(i_word) == A_DRIFT_BUDGET) begin
        o_rdata[DRIFT_BUDGET_W-1:0] = drift_budget_r;
      end
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ecc_en_r       <= 1'b1;
      refresh_en_r   <= 1'b1;
      train_start_r  <= 1'b0;
      phyctl_valid_r <= 1'b0;
      phyctl_pc_r    <= 1'b0;
      phyctl_sel_r   <= PHYCTL_GATE;
      phyctl_index_r <= '0;
      phyctl_value_r <= '0;
      timing_r       <= TIMING_DEFAULT;
      for (int r = 0; r < NUM_REQS; r++) begin
        qos_cfg_r.weight[r]  <= RESET_WEIGHT;
        qos_cfg_r.resv_rd[r] <= (r == MAINT_REQ) ? RESET_RESV_RD_MNT : RESET_RESV_RD_PORT;
        qos_cfg_r.resv_wr[r] <= (r == MAINT_REQ) ? RESET_RESV_WR_MNT : RESET_RESV_WR_PORT;
      end
      qos_cfg_r.quantum     <= RESET_QUANTUM;
      qos_cfg_r.deficit_cap <= RESET_DEFICIT_CAP;
      qos_cfg_r.age_cap     <= RESET_AGE_CAP;
      qos_cfg_r.row_age     <= RESET_ROW_AGE;
      for (int p = 0; p < NUM_PORTS; p++) begin
        partition_r[p] <= RESET_PARTITION;
      end
      sched_cfg_r.wr_high    <= RESET_WR_HIGH;
      sched_cfg_r.wr_low     <= RESET_WR_LOW;
      sched_cfg_r.wr_age_cap <= RESET_WR_AGE_CAP;
      sched_cfg_r.hit_cap    <= RESET_HIT_CAP;
      ref_cap_r              <= RESET_REF_CAP;
      drift_period_r         <= RESET_DRIFT_PERIOD;
      drift_budget_r         <= RESET_DRIFT_BUDGET;
    end else begin
      ecc_en_r       <= ecc_en_nxt;
      refresh_en_r   <= refresh_en_nxt;
      train_start_r  <= train_start_nxt;
      phyctl_valid_r <= phyctl_valid_nxt;
      phyctl_pc_r    <= phyctl_pc_nxt;
      phyctl_sel_r   <= phyctl_sel_nxt;
      phyctl_index_r <= phyctl_index_nxt;
      phyctl_value_r <= phyctl_value_nxt;
      timing_r       <= timing_nxt;
      qos_cfg_r      <= qos_cfg_nxt;
      partition_r    <= partition_nxt;
      sched_cfg_r    <= sched_cfg_nxt;
      ref_cap_r      <= ref_cap_nxt;
      drift_period_r <= drift_period_nxt;
      drift_budget_r <= drift_budget_nxt;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign o_timing       = timing_r;
  assign o_qos_cfg      = qos_cfg_r;
  assign o_partition    = partition_r;
  assign o_sched_cfg    = sched_cfg_r;
  assign o_ecc_en       = ecc_en_r;
  assign o_refresh_en   = refresh_en_r;
  assign o_ref_cap      = ref_cap_r;
  assign o_train_start  = train_start_r;
  assign o_drift_period = drift_period_r;
  assign o_drift_budget = drift_budget_r;
  assign o_phyctl_valid = phyctl_valid_r;
  assign o_phyctl_pc    = phyctl_pc_r;
  assign o_phyctl_sel   = phyctl_sel_r;
  assign o_phyctl_index = phyctl_index_r;
  assign o_phyctl_value = phyctl_value_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // Control pulses come only from their register writes
  a_train_start_src :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_train_start |-> $past(
      i_wr_en
  ) && (int'($past(
      i_word
  )) == A_CTRL));

  a_phyctl_src :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_phyctl_valid |-> $past(
      i_wr_en
  ) && (int'($past(
      i_word
  )) == A_PHY_CTL));

  // Configuration changes only on a write
  a_cfg_write_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_wr_en |=> $stable(
      timing_r
  ) && $stable(
      qos_cfg_r
  ) && $stable(
      partition_r
  ) && $stable(
      sched_cfg_r
  ) && $stable(
      ref_cap_r
  ));
`endif

endmodule
