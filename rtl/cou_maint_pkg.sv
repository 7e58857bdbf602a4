// =============================================================================
// cou_maint_pkg.sv : training and drift tracking types and patterns
// =============================================================================

package cou_maint_pkg;
  import cou_pkg::*;
  import cou_secded_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int DQ_BITS = NUM_LANES * LANE_BEAT_W;
  localparam int DQ_W = 7;
  localparam int TAP_W = 6;
  localparam int NUM_TAPS = 1 << TAP_W;
  localparam int GATE_W = 3;
  localparam int NUM_GATES = 1 << GATE_W;
  localparam int VREF_W = 6;
  localparam int EYE_W = TAP_W + 1;
  localparam int LANE_W = 4;
  localparam int TAP_DEFAULT = 32;
  localparam int VREF_DEFAULT = 32;

  // Vref codes of the two-dimensional sweep
  localparam int NUM_VREFS = 8;
  localparam int VREF_INDEX_W = 3;
  localparam int VREF_FIRST = 16;
  localparam int VREF_STEP = 4;

  // ===========================================================================
  // Maintenance region and read-pattern mode
  // ===========================================================================
  localparam bank_t MAINT_BANK_A = 4'd11;
  localparam bank_t MAINT_BANK_B = 4'd15;
  localparam row_t MAINT_ROW = '1;
  localparam col_t COL_DRIFT_READ = 5'd0;
  localparam col_t COL_PATTERN_READ = 5'd1;
  localparam col_t COL_WRITE_BASE = 5'd8;
  localparam col_t COL_DRIFT_WRITE = 5'd16;

  // Probe-tap sets
  localparam probe_t PROBE_MAIN = 3'd0;
  localparam probe_t PROBE_TRAIN = 3'd1;

  // Drift accesses: four probe reads, four probe writes and their read-backs
  localparam int DRIFT_SETS = NUM_PROBE_SETS;
  localparam int DRIFT_ACCESSES = 3 * DRIFT_SETS;
  localparam int DRIFT_RESULTS = 2 * DRIFT_SETS;
  localparam int RESULT_W = 3;

  localparam bank_t MR_PATTERN = 4'd15;
  localparam logic [12:0] TRAIN_SEED = 13'h0B5A;
  localparam row_t MR_PATTERN_ON = {TRAIN_SEED, 1'b1};
  localparam row_t MR_PATTERN_OFF = '0;

  // ===========================================================================
  // Types
  // ===========================================================================
  typedef logic [DQ_BITS-1:0] dq_mask_t;
  typedef logic [TAP_W-1:0] tap_t;
  typedef logic [EYE_W-1:0] eye_t;
  typedef logic [GATE_W-1:0] gate_t;
  typedef logic [VREF_W-1:0] vref_t;
  typedef logic [DQ_W-1:0] dq_t;

  // One maintenance operation of a pseudo-channel
  typedef enum logic [1:0] {
    OP_READ       = 2'd0,
    OP_WRITE_READ = 2'd1,
    OP_WRITE      = 2'd2
  } maint_op_e;

  typedef logic [RESULT_W-1:0] result_t;

  // A streamed operation frees the port at its grant, and its read returns
  // on its own with its result number. member picks bank B of VBA 7.
  typedef struct packed {
    maint_op_e kind;
    logic      member;
    col_t      col;
    logic      two_reads;
    probe_t    probe;
    logic      pattern_mode;
    logic      stream;
    result_t   result;
  } maint_op_t;

  // PHY control update
  typedef struct packed {
    logic                      valid;
    logic                      pc;
    phyctl_sel_e               sel;
    logic [PHYCTL_INDEX_W-1:0] index;
    logic [PHYCTL_VALUE_W-1:0] value;
  } phyctl_t;

  // Training steps as reported in TRAIN_INFO
  typedef enum logic [2:0] {
    STEP_NONE  = 3'd0,
    STEP_GATE  = 3'd1,
    STEP_READ  = 3'd2,
    STEP_WRITE = 3'd3,
    STEP_VREF  = 3'd4
  } train_step_e;

  // TRAIN_INFO fields
  localparam int INFO_STEP_LSB = 0;
  localparam int INFO_PC_BIT = 3;
  localparam int INFO_INDEX_LSB = 4;
  localparam int INFO_ERROR_BIT = 16;
  localparam int INFO_DROPPED_BIT = 17;
  localparam int INFO_DONE_BIT = 18;

  // Result window entries within one pseudo-channel half
  localparam int RES_ADDR_W = 8;
  localparam int RES_GATE = 0;
  localparam int RES_SUMMARY = 1;
  localparam int RES_BIT_BASE = 8;

  // ===========================================================================
  // Patterns
  // ===========================================================================
  typedef logic [15:0] lfsr_t;

  function automatic lfsr_t lfsr_step(lfsr_t state);
    return {state[14:0], state[15] ^ state[13] ^ state[12] ^ state[10]};
  endfunction

  // Burst returned in read-pattern mode, lane l of beat w at 72w + 8l
  function automatic phy_data_t pattern_burst();
    phy_data_t burst;
    lfsr_t     state;
    burst = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      state = {TRAIN_SEED, 3'b001} ^ {4'(l), 12'h000};
      for (int w = 0; w < NUM_WORDS; w++) begin
        burst[(WORD_W+CHECK_W)*w+LANE_BEAT_W*l+:LANE_BEAT_W] = state[LANE_BEAT_W-1:0];
        for (int s = 0; s < LANE_BEAT_W; s++) begin
          state = lfsr_step(state);
        end
      end
    end
    return burst;
  endfunction

  // Write pattern P: data lanes of the read pattern
  function automatic axi_data_t pattern_data();
    phy_data_t burst;
    axi_data_t data;
    burst = pattern_burst();
    for (int w = 0; w < NUM_WORDS; w++) begin
      data[WORD_W*w+:WORD_W] = burst[(WORD_W+CHECK_W)*w+:WORD_W];
    end
    return data;
  endfunction

  // P as read back in normal mode, with its check bytes. The code columns are
  // copied once into a local, because constant evaluation of the package
  // constant inside the loop is very slow in Verilator.
  function automatic phy_data_t readback_burst();
    phy_data_t               burst;
    axi_data_t               data;
    columns_t                columns;
    logic      [ WORD_W-1:0] word;
    logic      [CHECK_W-1:0] check;
    columns = build_columns();
    data    = pattern_data();
    for (int w = 0; w < NUM_WORDS; w++) begin
      word  = data[WORD_W*w+:WORD_W];
      check = '0;
      for (int i = 0; i < WORD_W; i++) begin
        if (word[i]) begin
          check = check ^ columns[i];
        end
      end
      burst[(WORD_W+CHECK_W)*w+:WORD_W+CHECK_W] = {check, word};
    end
    return burst;
  endfunction

  localparam phy_data_t PATTERN_BURST = pattern_burst();
  localparam axi_data_t PATTERN_DATA = pattern_data();
  localparam phy_data_t READBACK_BURST = readback_burst();

endpackage
