// =============================================================================
// cou_regs_status.sv : status, interrupts, error log and event counters
// =============================================================================

module cou_regs_status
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

    // Refresh and drift events
    input logic [NUM_PC-1:0] i_ref_postpone_inc,
    input logic [NUM_PC-1:0] i_ref_forced_inc,
    input logic              i_drift_update_inc,
    input logic              i_drift_probe_inc,

    output logic o_irq
);

  // ===========================================================================
  // Event counters
  // ===========================================================================
  typedef enum int {
    CNT_ECC_CORR,
    CNT_ECC_UNCORR,
    CNT_REF_POSTPONED,
    CNT_REF_FORCED,
    CNT_DRIFT_UPDATES,
    CNT_DRIFT_PROBES,
    NUM_COUNTERS
  } counter_e;

  localparam int COUNTER_ADDR[NUM_COUNTERS] = '{
      A_ECC_CORR,
      A_ECC_UNCORR,
      A_REF_POSTPONED,
      A_REF_FORCED,
      A_DRIFT_UPDATES,
      A_DRIFT_PROBES
  };

  // ===========================================================================
  // Signals
  // ===========================================================================
  logic       [       IRQ_W-1:0]              irq_status_r;
  logic       [       IRQ_W-1:0]              irq_status_nxt;
  logic       [       IRQ_W-1:0]              irq_enable_r;
  logic       [       IRQ_W-1:0]              irq_enable_nxt;
  logic       [       IRQ_W-1:0]              irq_set;
  logic                                       gate_error_r;
  logic                                       gate_error_nxt;
  logic                                       train_error_r;

  logic                                       log_valid_r;
  logic                                       log_valid_nxt;
  axi_addr_t                                  log_addr_r;
  axi_addr_t                                  log_addr_nxt;
  logic       [     CHECK_W-1:0]              log_syndrome_r;
  logic       [     CHECK_W-1:0]              log_syndrome_nxt;
  logic                                       log_uncorr_r;
  logic                                       log_uncorr_nxt;
  ecc_event_t                                 first_event;

  logic       [NUM_COUNTERS-1:0][COUNT_W-1:0] count_r;
  logic       [NUM_COUNTERS-1:0][COUNT_W-1:0] count_nxt;
  logic       [NUM_COUNTERS-1:0][COUNT_W-1:0] count_inc;
  logic       [NUM_COUNTERS-1:0][COUNT_W-1:0] count_inc_r;
  logic       [NUM_COUNTERS-1:0]              count_clear;
  logic       [NUM_COUNTERS-1:0]              count_clear_r;

  // ===========================================================================
  // Events
  // ===========================================================================
  // Counts from both pseudo-channels
  always_comb begin
    count_inc = '0;
    count_inc[CNT_ECC_CORR] = COUNT_W'(i_ecc_corr_inc[0]) + COUNT_W'(i_ecc_corr_inc[1]);
    count_inc[CNT_ECC_UNCORR] = COUNT_W'(i_ecc_uncorr_inc[0]) + COUNT_W'(i_ecc_uncorr_inc[1]);
    count_inc[CNT_REF_POSTPONED] = COUNT_W'(i_ref_postpone_inc[0]) + COUNT_W'(i_ref_postpone_inc[1]);
    count_inc[CNT_REF_FORCED] = COUNT_W'(i_ref_forced_inc[0]) + COUNT_W'(i_ref_forced_inc[1]);
    count_inc[CNT_DRIFT_UPDATES] = COUNT_W'(i_drift_update_inc);
    count_inc[CNT_DRIFT_PROBES] = COUNT_W'(i_drift_probe_inc);
  end

  // PC0 is logged first when both report in one cycle
  assign first_event = i_ecc_event[0].valid ? i_ecc_event[0] : i_ecc_event[1];

  always_comb begin
    irq_set                  = '0;
    irq_set[IRQ_ECC_CORR]    = (count_inc[CNT_ECC_CORR] != '0);
    irq_set[IRQ_ECC_UNCORR]  = (count_inc[CNT_ECC_UNCORR] != '0);
    irq_set[IRQ_TRAIN_ERROR] = i_train_error && !train_error_r;
    irq_set[IRQ_GATE_ERROR]  = |i_gate_error;
  end

  always_comb begin
    for (int k = 0; k < NUM_COUNTERS; k++) begin
      count_clear[k] = i_wr_en && (int'(i_word) == COUNTER_ADDR[k]);
    end
  end

  // ===========================================================================
  // Register writes and events
  // ===========================================================================
  always_comb begin
    irq_enable_nxt   = irq_enable_r;
    irq_status_nxt   = irq_status_r;
    gate_error_nxt   = gate_error_r || (|i_gate_error);
    log_valid_nxt    = log_valid_r;
    log_addr_nxt     = log_addr_r;
    log_syndrome_nxt = log_syndrome_r;
    log_uncorr_nxt   = log_uncorr_r;
    count_nxt        = count_r;

    if (i_wr_en) begin
      if (int'(i_word) == A_IRQ_STATUS) begin
        irq_status_nxt = irq_status_r & ~i_wdata[IRQ_W-1:0];
      end
      if (int'(i_word) == A_IRQ_ENABLE) begin
        irq_enable_nxt = i_wdata[IRQ_W-1:0];
      end
      if ((int'(i_word) == A_ECC_LOG_INFO) && i_wdata[INFO_VALID]) begin
        log_valid_nxt    = 1'b0;
        log_addr_nxt     = '0;
        log_syndrome_nxt = '0;
        log_uncorr_nxt   = 1'b0;
      end
    end

    // Events win over a clear in the same cycle. The counters see the clear
    // and the increments one cycle late, to keep the late event inputs from
    // the back end off the adders.
    irq_status_nxt = irq_status_nxt | irq_set;
    for (int k = 0; k < NUM_COUNTERS; k++) begin
      if (count_clear_r[k]) begin
        count_nxt[k] = '0;
      end
      count_nxt[k] = sat_add(count_nxt[k], count_inc_r[k]);
    end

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
    o_rdata = '0;
    if (i_rd_en) begin
      if (int'(i_word) == A_STATUS) begin
        o_rdata[4:0] = {gate_error_r, i_train_error, i_train_busy, i_ready, i_init_done};
      end
      if (int'(i_word) == A_IRQ_STATUS) begin
        o_rdata[IRQ_W-1:0] = irq_status_r;
      end
      if (int'(i_word) == A_IRQ_ENABLE) begin
        o_rdata[IRQ_W-1:0] = irq_enable_r;
      end
      if (int'(i_word) == A_TRAIN_INFO) begin
        o_rdata = i_train_info;
      end
      if (int'(i_word) == A_ECC_LOG_ADDR) begin
        o_rdata[AXI_ADDR_W-1:0] = log_addr_r;
      end
      if (int'(i_word) == A_ECC_LOG_INFO) begin
        o_rdata[CHECK_W-1:0] = log_syndrome_r;
        o_rdata[INFO_UNCORR] = log_uncorr_r;
        o_rdata[INFO_VALID]  = log_valid_r;
      end
      for (int k = 0; k < NUM_COUNTERS; k++) begin
        if (int'(i_word) == COUNTER_ADDR[k]) begin
          o_rdata = count_r[k];
        end
      end
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r   <= '0;
      irq_enable_r   <= '0;
      gate_error_r   <= 1'b0;
      train_error_r  <= 1'b0;
      log_valid_r    <= 1'b0;
      log_addr_r     <= '0;
      log_syndrome_r <= '0;
      log_uncorr_r   <= 1'b0;
      count_r        <= '0;
      count_inc_r    <= '0;
      count_clear_r  <= '0;
    end else begin
      irq_status_r   <= irq_status_nxt;
      irq_enable_r   <= irq_enable_nxt;
      gate_error_r   <= gate_error_nxt;
      train_error_r  <= i_train_error;
      log_valid_r    <= log_valid_nxt;
      log_addr_r     <= log_addr_nxt;
      log_syndrome_r <= log_syndrome_nxt;
      log_uncorr_r   <= log_uncorr_nxt;
      count_r        <= count_nxt;
      count_inc_r    <= count_inc;
      count_clear_r  <= count_clear;
    end
  end

  assign o_irq = |(irq_status_r & irq_enable_r);

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // Logged error stays until cleared
  a_log_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    log_valid_r && !(i_wr_en && (int'(i_word) == A_ECC_LOG_INFO) && i_wdata[INFO_VALID])
    |=> log_valid_r && $stable(
      log_addr_r
  ) && $stable(
      log_syndrome_r
  ));

  // Interrupt status clears only by a write of 1
  a_irq_w1c :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_wr_en && (int'(i_word) == A_IRQ_STATUS)) |=> ($past(
      irq_status_r
  ) & ~irq_status_r) == '0);

  // Counters only fall on a write
  for (genvar k = 0; k < NUM_COUNTERS; k++) begin : g_count_check
    a_count_monotonic :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !count_clear_r[k] |=> count_r[k] >= $past(
        count_r[k]
    ));
  end
`endif

endmodule
