// =============================================================================
// cou_regs.sv : configuration, status and counter registers
// =============================================================================

module cou_regs
  import cou_pkg::*;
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
    input logic                         i_ready,
    input logic                         i_init_done,
    input logic                         i_train_busy,
    input logic                         i_train_error,
    input ecc_event_t [NUM_PC-1:0]      i_ecc_event,
    input logic       [NUM_PC-1:0][3:0] i_ecc_corr_inc,
    input logic       [NUM_PC-1:0][3:0] i_ecc_uncorr_inc,
    input logic       [NUM_PC-1:0]      i_gate_error,

    // Port statistics
    input logic [NUM_PORTS-1:0]            i_stat_rd_beat,
    input logic [NUM_PORTS-1:0]            i_stat_wr_beat,
    input logic [NUM_PORTS-1:0]            i_stat_rd_first,
    input logic [NUM_PORTS-1:0][LAT_W-1:0] i_stat_rd_lat,

    output logic o_irq
);

  // Access protocol: i_reg_req is a one-cycle pulse carrying i_reg_write,
  // i_reg_addr and i_reg_wdata. A write takes effect at the end of that
  // cycle. o_reg_ack is high exactly one cycle later, with o_reg_rdata (0 for
  // a write).

  // ===========================================================================
  // Register map
  // ===========================================================================
  // Word addresses (byte address / 4)
  localparam int REG_WORD_W = APB_ADDR_W - 2;
  localparam int A_ID = 'h000 >> 2;
  localparam int A_CTRL = 'h004 >> 2;
  localparam int A_STATUS = 'h008 >> 2;
  localparam int A_IRQ_STATUS = 'h00C >> 2;
  localparam int A_IRQ_ENABLE = 'h010 >> 2;
  localparam int A_PHY_CTL = 'h014 >> 2;
  localparam int A_TIMING = 'h040 >> 2;
  localparam int A_QOS_WEIGHT = 'h100 >> 2;
  localparam int A_QOS_QUANTUM = 'h114 >> 2;
  localparam int A_QOS_DEF_CAP = 'h118 >> 2;
  localparam int A_QOS_AGE_CAP = 'h11C >> 2;
  localparam int A_QOS_RESERVE = 'h120 >> 2;
  localparam int A_PARTITION = 'h140 >> 2;
  localparam int A_WR_WATERMARK = 'h160 >> 2;
  localparam int A_WR_AGE_CAP = 'h164 >> 2;
  localparam int A_HIT_CAP = 'h168 >> 2;
  localparam int A_REF_CTRL = 'h170 >> 2;
  localparam int A_DRIFT_PERIOD = 'h180 >> 2;
  localparam int A_DRIFT_BUDGET = 'h184 >> 2;
  localparam int A_ECC_LOG_ADDR = 'h1C0 >> 2;
  localparam int A_ECC_LOG_INFO = 'h1C4 >> 2;
  localparam int A_ECC_CORR = 'h1C8 >> 2;
  localparam int A_ECC_UNCORR = 'h1CC >> 2;
  localparam int A_PORT_STATS = 'h200 >> 2;

  localparam int NUM_TIMING_REGS = 22;
  localparam int STATS_STRIDE = 8;
  localparam int NUM_PORT_STATS = 5;

  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h434F_0100;

  // Field positions
  localparam int CTRL_ECC_EN = 0;
  localparam int CTRL_REFRESH_EN = 1;
  localparam int CTRL_TRAIN_START = 8;
  localparam int IRQ_W = 4;
  localparam int IRQ_ECC_CORR = 0;
  localparam int IRQ_ECC_UNCORR = 1;
  localparam int IRQ_TRAIN_ERROR = 2;
  localparam int IRQ_GATE_ERROR = 3;
  localparam int INFO_VALID = 31;
  localparam int INFO_UNCORR = 8;

  // Reset values
  localparam logic [WEIGHT_W-1:0] RESET_WEIGHT = 8'd1;
  localparam logic [QUANTUM_W-1:0] RESET_QUANTUM = 8'd64;
  localparam logic [DEFICIT_W-1:0] RESET_DEFICIT_CAP = 16'd1024;
  localparam logic [AGE_W-1:0] RESET_AGE_CAP = 12'd1024;
  localparam logic [RESV_RD_W-1:0] RESET_RESV_RD_PORT = 6'd8;
  localparam logic [RESV_WR_W-1:0] RESET_RESV_WR_PORT = 5'd4;
  localparam logic [RESV_RD_W-1:0] RESET_RESV_RD_MNT = 6'd2;
  localparam logic [RESV_WR_W-1:0] RESET_RESV_WR_MNT = 5'd2;
  localparam logic [WMARK_W-1:0] RESET_WR_HIGH = 6'd24;
  localparam logic [WMARK_W-1:0] RESET_WR_LOW = 6'd8;
  localparam logic [AGE_W-1:0] RESET_WR_AGE_CAP = 12'd256;
  localparam logic [HITCAP_W-1:0] RESET_HIT_CAP = 6'd16;
  localparam logic [REF_CAP_W-1:0] RESET_REF_CAP = 4'd4;
  localparam logic [DRIFT_PERIOD_W-1:0] RESET_DRIFT_PERIOD = 24'd2665;
  localparam logic [DRIFT_BUDGET_W-1:0] RESET_DRIFT_BUDGET = 16'd16;

  localparam partition_t RESET_PARTITION = '{pc_mask: 2'b11, bank_lo: 4'd0, bank_hi: 4'd15};

  // ===========================================================================
  // Signals
  // ===========================================================================
  // Access decode
  logic        [    REG_WORD_W-1:0]                                  word;
  logic                                                              wr_en;
  logic                                                              rd_en;
  logic                                                              unused_byte_addr;

  // Control and status
  logic                                                              ecc_en_r;
  logic                                                              ecc_en_nxt;
  logic                                                              refresh_en_r;
  logic                                                              refresh_en_nxt;
  logic                                                              train_start_r;
  logic                                                              train_start_nxt;
  logic        [         IRQ_W-1:0]                                  irq_status_r;
  logic        [         IRQ_W-1:0]                                  irq_status_nxt;
  logic        [         IRQ_W-1:0]                                  irq_enable_r;
  logic        [         IRQ_W-1:0]                                  irq_enable_nxt;
  logic        [         IRQ_W-1:0]                                  irq_set;
  logic                                                              gate_error_r;
  logic                                                              gate_error_nxt;
  logic                                                              train_error_r;

  // PHY control
  logic                                                              phyctl_valid_r;
  logic                                                              phyctl_valid_nxt;
  logic                                                              phyctl_pc_r;
  logic                                                              phyctl_pc_nxt;
  phyctl_sel_e                                                       phyctl_sel_r;
  phyctl_sel_e                                                       phyctl_sel_nxt;
  logic        [PHYCTL_INDEX_W-1:0]                                  phyctl_index_r;
  logic        [PHYCTL_INDEX_W-1:0]                                  phyctl_index_nxt;
  logic        [PHYCTL_VALUE_W-1:0]                                  phyctl_value_r;
  logic        [PHYCTL_VALUE_W-1:0]                                  phyctl_value_nxt;

  // Configuration
  timing_t                                                           timing_r;
  timing_t                                                           timing_nxt;
  qos_cfg_t                                                          qos_cfg_r;
  qos_cfg_t                                                          qos_cfg_nxt;
  partition_t  [     NUM_PORTS-1:0]                                  partition_r;
  partition_t  [     NUM_PORTS-1:0]                                  partition_nxt;
  sched_cfg_t                                                        sched_cfg_r;
  sched_cfg_t                                                        sched_cfg_nxt;
  logic        [     REF_CAP_W-1:0]                                  ref_cap_r;
  logic        [     REF_CAP_W-1:0]                                  ref_cap_nxt;
  logic        [DRIFT_PERIOD_W-1:0]                                  drift_period_r;
  logic        [DRIFT_PERIOD_W-1:0]                                  drift_period_nxt;
  logic        [DRIFT_BUDGET_W-1:0]                                  drift_budget_r;
  logic        [DRIFT_BUDGET_W-1:0]                                  drift_budget_nxt;

  // ECC log and counts
  logic                                                              log_valid_r;
  logic                                                              log_valid_nxt;
  axi_addr_t                                                         log_addr_r;
  axi_addr_t                                                         log_addr_nxt;
  logic        [       CHECK_W-1:0]                                  log_syndrome_r;
  logic        [       CHECK_W-1:0]                                  log_syndrome_nxt;
  logic                                                              log_uncorr_r;
  logic                                                              log_uncorr_nxt;
  logic        [       COUNT_W-1:0]                                  corr_count_r;
  logic        [       COUNT_W-1:0]                                  corr_count_nxt;
  logic        [       COUNT_W-1:0]                                  uncorr_count_r;
  logic        [       COUNT_W-1:0]                                  uncorr_count_nxt;
  logic        [       COUNT_W-1:0]                                  corr_inc;
  logic        [       COUNT_W-1:0]                                  uncorr_inc;
  ecc_event_t                                                        first_event;

  // Port statistics
  logic        [     NUM_PORTS-1:0][NUM_PORT_STATS-1:0]              stat_clr;
  logic        [     NUM_PORTS-1:0][NUM_PORT_STATS-1:0][COUNT_W-1:0] stat_value;

  // Read return
  logic                                                              ack_r;
  logic        [    APB_DATA_W-1:0]                                  rdata_r;
  logic        [    APB_DATA_W-1:0]                                  rdata_nxt;

  // ===========================================================================
  // Helpers
  // ===========================================================================
  function automatic logic [COUNT_W-1:0] sat_add(logic [COUNT_W-1:0] base, logic [COUNT_W-1:0] inc);
    logic [COUNT_W:0] sum;
    sum = {1'b0, base} + {1'b0, inc};
    return sum[COUNT_W] ? '1 : sum[COUNT_W-1:0];
  endfunction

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

  // Word address inside a block of registers
  function automatic logic in_block(logic [REG_WORD_W-1:0] w, int base, int count);
    return (int'(w) >= base) && (int'(w) < base + count);
  endfunction

  // ===========================================================================
  // Access decode
  // ===========================================================================
  assign word = i_reg_addr[APB_ADDR_W-1:2];
  assign wr_en = i_reg_req && i_reg_write;
  assign rd_en = i_reg_req && !i_reg_write;

  // Byte offset within a word is ignored
  assign unused_byte_addr = ^i_reg_addr[1:0];

  // ===========================================================================
  // Events
  // ===========================================================================
  // Counts from both pseudo-channels
  assign corr_inc = COUNT_W'(i_ecc_corr_inc[0]) + COUNT_W'(i_ecc_corr_inc[1]);
  assign uncorr_inc = COUNT_W'(i_ecc_uncorr_inc[0]) + COUNT_W'(i_ecc_uncorr_inc[1]);

  // PC0 is logged first when both report in one cycle
  assign first_event = i_ecc_event[0].valid ? i_ecc_event[0] : i_ecc_event[1];

  always_comb begin
    irq_set                  = '0;
    irq_set[IRQ_ECC_CORR]    = (corr_inc != '0);
    irq_set[IRQ_ECC_UNCORR]  = (uncorr_inc != '0);
    irq_set[IRQ_TRAIN_ERROR] = i_train_error && !train_error_r;
    irq_set[IRQ_GATE_ERROR]  = |i_gate_error;
  end

  // ===========================================================================
  // Register writes and events
  // ===========================================================================
  always_comb begin
    ecc_en_nxt       = ecc_en_r;
    refresh_en_nxt   = refresh_en_r;
    train_start_nxt  = 1'b0;
    irq_enable_nxt   = irq_enable_r;
    irq_status_nxt   = irq_status_r;
    gate_error_nxt   = gate_error_r || (|i_gate_error);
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
    log_valid_nxt    = log_valid_r;
    log_addr_nxt     = log_addr_r;
    log_syndrome_nxt = log_syndrome_r;
    log_uncorr_nxt   = log_uncorr_r;
    corr_count_nxt   = corr_count_r;
    uncorr_count_nxt = uncorr_count_r;
    stat_clr         = '0;

    // Software writes
    if (wr_en) begin
      if (int'(word) == A_CTRL) begin
        ecc_en_nxt      = i_reg_wdata[CTRL_ECC_EN];
        refresh_en_nxt  = i_reg_wdata[CTRL_REFRESH_EN];
        train_start_nxt = i_reg_wdata[CTRL_TRAIN_START];
      end
      if (int'(word) == A_IRQ_STATUS) begin
        irq_status_nxt = irq_status_r & ~i_reg_wdata[IRQ_W-1:0];
      end
      if (int'(word) == A_IRQ_ENABLE) begin
        irq_enable_nxt = i_reg_wdata[IRQ_W-1:0];
      end
      if (int'(word) == A_PHY_CTL) begin
        phyctl_valid_nxt = 1'b1;
        phyctl_sel_nxt   = phyctl_sel_e'(i_reg_wdata[2:0]);
        phyctl_pc_nxt    = i_reg_wdata[3];
        phyctl_index_nxt = i_reg_wdata[4+:PHYCTL_INDEX_W];
        phyctl_value_nxt = i_reg_wdata[16+:PHYCTL_VALUE_W];
      end
      if (in_block(word, A_TIMING, NUM_TIMING_REGS)) begin
        timing_nxt = timing_write(timing_r, int'(word) - A_TIMING, i_reg_wdata[TIMING_W-1:0]);
      end
      for (int r = 0; r < NUM_REQS; r++) begin
        if (int'(word) == A_QOS_WEIGHT + r) begin
          qos_cfg_nxt.weight[r] = i_reg_wdata[WEIGHT_W-1:0];
        end
        if (int'(word) == A_QOS_RESERVE + r) begin
          qos_cfg_nxt.resv_rd[r] = i_reg_wdata[RESV_RD_W-1:0];
          qos_cfg_nxt.resv_wr[r] = i_reg_wdata[8+:RESV_WR_W];
        end
      end
      if (int'(word) == A_QOS_QUANTUM) begin
        qos_cfg_nxt.quantum = i_reg_wdata[QUANTUM_W-1:0];
      end
      if (int'(word) == A_QOS_DEF_CAP) begin
        qos_cfg_nxt.deficit_cap = i_reg_wdata[DEFICIT_W-1:0];
      end
      if (int'(word) == A_QOS_AGE_CAP) begin
        qos_cfg_nxt.age_cap = i_reg_wdata[AGE_W-1:0];
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (int'(word) == A_PARTITION + p) begin
          partition_nxt[p].pc_mask = i_reg_wdata[NUM_PC-1:0];
          partition_nxt[p].bank_lo = i_reg_wdata[8+:BANK_W];
          partition_nxt[p].bank_hi = i_reg_wdata[12+:BANK_W];
        end
        for (int s = 0; s < NUM_PORT_STATS; s++) begin
          if (int'(word) == A_PORT_STATS + STATS_STRIDE * p + s) begin
            stat_clr[p][s] = 1'b1;
          end
        end
      end
      if (int'(word) == A_WR_WATERMARK) begin
        sched_cfg_nxt.wr_high = i_reg_wdata[WMARK_W-1:0];
        sched_cfg_nxt.wr_low  = i_reg_wdata[8+:WMARK_W];
      end
      if (int'(word) == A_WR_AGE_CAP) begin
        sched_cfg_nxt.wr_age_cap = i_reg_wdata[AGE_W-1:0];
      end
      if (int'(word) == A_HIT_CAP) begin
        sched_cfg_nxt.hit_cap = i_reg_wdata[HITCAP_W-1:0];
      end
      if (int'(word) == A_REF_CTRL) begin
        ref_cap_nxt = i_reg_wdata[REF_CAP_W-1:0];
      end
      if (int'(word) == A_DRIFT_PERIOD) begin
        drift_period_nxt = i_reg_wdata[DRIFT_PERIOD_W-1:0];
      end
      if (int'(word) == A_DRIFT_BUDGET) begin
        drift_budget_nxt = i_reg_wdata[DRIFT_BUDGET_W-1:0];
      end
      if ((int'(word) == A_ECC_LOG_INFO) && i_reg_wdata[INFO_VALID]) begin
        log_valid_nxt    = 1'b0;
        log_addr_nxt     = '0;
        log_syndrome_nxt = '0;
        log_uncorr_nxt   = 1'b0;
      end
      if (int'(word) == A_ECC_CORR) begin
        corr_count_nxt = '0;
      end
      if (int'(word) == A_ECC_UNCORR) begin
        uncorr_count_nxt = '0;
      end
    end

    // Events win over a clear in the same cycle
    irq_status_nxt   = irq_status_nxt | irq_set;
    corr_count_nxt   = sat_add(corr_count_nxt, corr_inc);
    uncorr_count_nxt = sat_add(uncorr_count_nxt, uncorr_inc);

    // Error log holds the first failing word until cleared
    if (!log_valid_nxt && first_event.valid) begin
      log_valid_nxt = 1'b1;
      log_addr_nxt = {
        first_event.row,
        bank_vba(first_event.bank),
        first_event.pc,
        first_event.col,
        first_event.bank[2],
        first_event.word,
        3'b000
      };
      log_syndrome_nxt = first_event.syndrome;
      log_uncorr_nxt = first_event.uncorrectable;
    end
  end

  // ===========================================================================
  // Read data
  // ===========================================================================
  always_comb begin
    rdata_nxt = '0;
    if (rd_en) begin
      if (int'(word) == A_ID) begin
        rdata_nxt = ID_VALUE;
      end
      if (int'(word) == A_CTRL) begin
        rdata_nxt[CTRL_ECC_EN]     = ecc_en_r;
        rdata_nxt[CTRL_REFRESH_EN] = refresh_en_r;
      end
      if (int'(word) == A_STATUS) begin
        rdata_nxt[4:0] = {gate_error_r, i_train_error, i_train_busy, i_ready, i_init_done};
      end
      if (int'(word) == A_IRQ_STATUS) begin
        rdata_nxt[IRQ_W-1:0] = irq_status_r;
      end
      if (int'(word) == A_IRQ_ENABLE) begin
        rdata_nxt[IRQ_W-1:0] = irq_enable_r;
      end
      if (in_block(word, A_TIMING, NUM_TIMING_REGS)) begin
        rdata_nxt = timing_read(timing_r, int'(word) - A_TIMING);
      end
      for (int r = 0; r < NUM_REQS; r++) begin
        if (int'(word) == A_QOS_WEIGHT + r) begin
          rdata_nxt[WEIGHT_W-1:0] = qos_cfg_r.weight[r];
        end
        if (int'(word) == A_QOS_RESERVE + r) begin
          rdata_nxt[RESV_RD_W-1:0] = qos_cfg_r.resv_rd[r];
          rdata_nxt[8+:RESV_WR_W]  = qos_cfg_r.resv_wr[r];
        end
      end
      if (int'(word) == A_QOS_QUANTUM) begin
        rdata_nxt[QUANTUM_W-1:0] = qos_cfg_r.quantum;
      end
      if (int'(word) == A_QOS_DEF_CAP) begin
        rdata_nxt[DEFICIT_W-1:0] = qos_cfg_r.deficit_cap;
      end
      if (int'(word) == A_QOS_AGE_CAP) begin
        rdata_nxt[AGE_W-1:0] = qos_cfg_r.age_cap;
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (int'(word) == A_PARTITION + p) begin
          rdata_nxt[NUM_PC-1:0] = partition_r[p].pc_mask;
          rdata_nxt[8+:BANK_W]  = partition_r[p].bank_lo;
          rdata_nxt[12+:BANK_W] = partition_r[p].bank_hi;
        end
        for (int s = 0; s < NUM_PORT_STATS; s++) begin
          if (int'(word) == A_PORT_STATS + STATS_STRIDE * p + s) begin
            rdata_nxt = stat_value[p][s];
          end
        end
      end
      if (int'(word) == A_WR_WATERMARK) begin
        rdata_nxt[WMARK_W-1:0] = sched_cfg_r.wr_high;
        rdata_nxt[8+:WMARK_W]  = sched_cfg_r.wr_low;
      end
      if (int'(word) == A_WR_AGE_CAP) begin
        rdata_nxt[AGE_W-1:0] = sched_cfg_r.wr_age_cap;
      end
      if (int'(word) == A_HIT_CAP) begin
        rdata_nxt[HITCAP_W-1:0] = sched_cfg_r.hit_cap;
      end
      if (int'(word) == A_REF_CTRL) begin
        rdata_nxt[REF_CAP_W-1:0] = ref_cap_r;
      end
      if (int'(word) == A_DRIFT_PERIOD) begin
        rdata_nxt[DRIFT_PERIOD_W-1:0] = drift_period_r;
      end
      if (int'(word) == A_DRIFT_BUDGET) begin
        rdata_nxt[DRIFT_BUDGET_W-1:0] = drift_budget_r;
      end
      if (int'(word) == A_ECC_LOG_ADDR) begin
        rdata_nxt[AXI_ADDR_W-1:0] = log_addr_r;
      end
      if (int'(word) == A_ECC_LOG_INFO) begin
        rdata_nxt[CHECK_W-1:0] = log_syndrome_r;
        rdata_nxt[INFO_UNCORR] = log_uncorr_r;
        rdata_nxt[INFO_VALID]  = log_valid_r;
      end
      if (int'(word) == A_ECC_CORR) begin
        rdata_nxt = corr_count_r;
      end
      if (int'(word) == A_ECC_UNCORR) begin
        rdata_nxt = uncorr_count_r;
      end
    end
  end

  // ===========================================================================
  // Port statistics
  // ===========================================================================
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
  // Registers
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ecc_en_r       <= 1'b1;
      refresh_en_r   <= 1'b1;
      train_start_r  <= 1'b0;
      irq_status_r   <= '0;
      irq_enable_r   <= '0;
      gate_error_r   <= 1'b0;
      train_error_r  <= 1'b0;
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
      log_valid_r            <= 1'b0;
      log_addr_r             <= '0;
      log_syndrome_r         <= '0;
      log_uncorr_r           <= 1'b0;
      corr_count_r           <= '0;
      uncorr_count_r         <= '0;
      ack_r                  <= 1'b0;
      rdata_r                <= '0;
    end else begin
      ecc_en_r       <= ecc_en_nxt;
      refresh_en_r   <= refresh_en_nxt;
      train_start_r  <= train_start_nxt;
      irq_status_r   <= irq_status_nxt;
      irq_enable_r   <= irq_enable_nxt;
      gate_error_r   <= gate_error_nxt;
      train_error_r  <= i_train_error;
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
      log_valid_r    <= log_valid_nxt;
      log_addr_r     <= log_addr_nxt;
      log_syndrome_r <= log_syndrome_nxt;
      log_uncorr_r   <= log_uncorr_nxt;
      corr_count_r   <= corr_count_nxt;
      uncorr_count_r <= uncorr_count_nxt;
      ack_r          <= i_reg_req;
      rdata_r        <= rdata_nxt;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign o_reg_ack      = ack_r;
  assign o_reg_rdata    = rdata_r;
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
  assign o_irq          = |(irq_status_r & irq_enable_r);

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // One acknowledge per request, one cycle later
  a_ack_follows_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_reg_req |=> o_reg_ack);

  a_ack_only_after_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_reg_ack |-> $past(i_reg_req));

  // Control pulses come only from their register writes
  a_train_start_src :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_train_start |-> $past(
      wr_en
  ) && (int'($past(
      word
  )) == A_CTRL));

  a_phyctl_src :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_phyctl_valid |-> $past(
      wr_en
  ) && (int'($past(
      word
  )) == A_PHY_CTL));

  // Logged error stays until cleared
  a_log_hold :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    log_valid_r && !(wr_en && (int'(word) == A_ECC_LOG_INFO) && i_reg_wdata[INFO_VALID])
    |=> log_valid_r && $stable(
      log_addr_r
  ) && $stable(
      log_syndrome_r
  ));

  // Interrupt status clears only by a write of 1
  a_irq_w1c :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    !(wr_en && (int'(word) == A_IRQ_STATUS)) |=> ($past(
      irq_status_r
  ) & ~irq_status_r) == '0);
`endif

endmodule
