// =============================================================================
// cou_regs_pkg.sv : register map addresses and field positions
// =============================================================================

package cou_regs_pkg;
  import cou_pkg::*;

  // ===========================================================================
  // Word addresses (byte address / 4)
  // ===========================================================================
  localparam int REG_WORD_W = APB_ADDR_W - 2;

  typedef logic [REG_WORD_W-1:0] reg_word_t;

  localparam int A_ID = 'h000 >> 2;
  localparam int A_CTRL = 'h004 >> 2;
  localparam int A_STATUS = 'h008 >> 2;
  localparam int A_IRQ_STATUS = 'h00C >> 2;
  localparam int A_IRQ_ENABLE = 'h010 >> 2;
  localparam int A_PHY_CTL = 'h014 >> 2;
  localparam int A_TRAIN_INFO = 'h018 >> 2;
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
  localparam int A_ROW_AGE = 'h16C >> 2;
  localparam int A_REF_CTRL = 'h170 >> 2;
  localparam int A_REF_POSTPONED = 'h174 >> 2;
  localparam int A_REF_FORCED = 'h178 >> 2;
  localparam int A_DRIFT_PERIOD = 'h180 >> 2;
  localparam int A_DRIFT_BUDGET = 'h184 >> 2;
  localparam int A_DRIFT_UPDATES = 'h188 >> 2;
  localparam int A_DRIFT_PROBES = 'h18C >> 2;
  localparam int A_ECC_LOG_ADDR = 'h1C0 >> 2;
  localparam int A_ECC_LOG_INFO = 'h1C4 >> 2;
  localparam int A_ECC_CORR = 'h1C8 >> 2;
  localparam int A_ECC_UNCORR = 'h1CC >> 2;
  localparam int A_PORT_STATS = 'h200 >> 2;
  localparam int A_TRAIN_RESULT = 'h400 >> 2;

  localparam int NUM_TIMING_REGS = 22;
  localparam int STATS_STRIDE = 8;
  localparam int NUM_PORT_STATS = 5;
  localparam int RESULT_ADDR_W = 8;
  localparam int NUM_TRAIN_RESULTS = 1 << RESULT_ADDR_W;

  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h434F_0100;

  // ===========================================================================
  // Field positions
  // ===========================================================================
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

  // ===========================================================================
  // Helpers
  // ===========================================================================
  // Word address inside a block of registers
  function automatic logic in_block(reg_word_t w, int base, int count);
    return (int'(w) >= base) && (int'(w) < base + count);
  endfunction

  function automatic logic [COUNT_W-1:0] sat_add(logic [COUNT_W-1:0] base, logic [COUNT_W-1:0] inc);
    logic [COUNT_W:0] sum;
    sum = {1'b0, base} + {1'b0, inc};
    return sum[COUNT_W] ? '1 : sum[COUNT_W-1:0];
  endfunction

endpackage
