// =============================================================================
// tb_datapath.sv : write buffer, read path and SECDED testbench
// =============================================================================

module tb_datapath;
  import cou_pkg::*;
  import tb_datapath_ref_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================
  localparam int CLK_HALF = 5;
  localparam int CODE_W = WORD_W + CHECK_W;
  localparam int NUM_BLOCKS = 24;
  localparam int REQ_SLOTS = 8;
  localparam int WATCHDOG = 400000;
  localparam int GATE_SLACK = 8;
  // Cycles from the release of a burst to its read-path outputs
  localparam int READ_OUT_DELAY = 4;
  localparam int CODEC_WORDS = 600;

  typedef enum int {
    STRB_EMPTY,
    STRB_FULL,
    STRB_PARTIAL
  } strb_kind_e;

  // ===========================================================================
  // Clock and DUT signals
  // ===========================================================================
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #CLK_HALF clk = ~clk;
  end

  short_tck_t                wl;
  logic       [ RDLAT_W-1:0] rd_lat;
  logic                      ecc_en;

  logic       [NUM_REQS-1:0] wr_valid;
  wb_slot_t   [NUM_REQS-1:0] wr_slot;
  axi_data_t  [NUM_REQS-1:0] wr_data;
  axi_strb_t  [NUM_REQS-1:0] wr_strb;
  logic       [NUM_REQS-1:0] wr_ready;
  logic                      wr_issue_valid;
  logic                      wr_issue_phase;
  wtag_t                     wr_issue_tag;
  logic                      wdata_valid;
  logic                      wdata_phase;
  phy_data_t                 wdata;
  word_mask_t                wmask;
  logic                      free_valid;
  wb_slot_t                  free_slot;

  lane_mask_t                phy_valid;
  phy_data_t                 phy_rdata;
  logic                      rd_issue_valid;
  rtag_t                     rd_issue_tag;
  logic                      rb_valid;
  req_id_t                   rb_port;
  rb_slot_t                  rb_slot;
  axi_data_t                 rb_data;
  logic                      rb_err;
  logic                      rmw_valid;
  rmw_idx_t                  rmw_idx;
  axi_data_t                 rmw_data;
  word_mask_t                rmw_bad;
  logic                      maint_valid;
  phy_data_t                 maint_data;
  ecc_event_t                ecc_event;
  logic       [         3:0] ecc_corr_inc;
  logic       [         3:0] ecc_uncorr_inc;
  logic                      gate_error;
  logic                      wr_inflight;
  logic                      rd_inflight;

  logic       [  WORD_W-1:0] codec_data;
  logic       [ CHECK_W-1:0] codec_check_in;
  logic       [ CHECK_W-1:0] codec_check;
  logic       [  WORD_W-1:0] codec_out_data;
  logic       [ CHECK_W-1:0] codec_out_check;
  logic       [ CHECK_W-1:0] codec_syndrome;
  logic                      codec_corrected;
  logic                      codec_uncorrectable;

  // ===========================================================================
  // Units under test
  // ===========================================================================
  cou_secded_enc u_codec_enc (
      .i_data (codec_data),
      .o_check(codec_check)
  );

  cou_secded_dec u_codec_dec (
      .i_clk          (clk),
      .i_data         (codec_data),
      .i_check        (codec_check_in),
      .i_correct      (1'b1),
      .o_data         (codec_out_data),
      .o_check        (codec_out_check),
      .o_syndrome     (codec_syndrome),
      .o_corrected    (codec_corrected),
      .o_uncorrectable(codec_uncorrectable)
  );

  cou_wbuf u_wbuf (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_wl            (wl),
      .i_ecc_en        (ecc_en),
      .i_wr_valid      (wr_valid),
      .i_wr_slot       (wr_slot),
      .i_wr_data       (wr_data),
      .i_wr_strb       (wr_strb),
      .o_wr_ready      (wr_ready),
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
      .o_free_valid    (free_valid),
      .o_free_slot     (free_slot),
      .o_wr_inflight   (wr_inflight)
  );

  cou_rdpath #(
      .PC(1)
  ) u_rdpath (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_rd_lat         (rd_lat),
      .i_ecc_en         (ecc_en),
      .i_phy_rdata_valid(phy_valid),
      .i_phy_rdata      (phy_rdata),
      .i_rd_issue_valid (rd_issue_valid),
      .i_rd_issue_tag   (rd_issue_tag),
      .o_rb_valid       (rb_valid),
      .o_rb_port        (rb_port),
      .o_rb_slot        (rb_slot),
      .o_rb_data        (rb_data),
      .o_rb_err         (rb_err),
      .o_rmw_valid      (rmw_valid),
      .o_rmw_idx        (rmw_idx),
      .o_rmw_data       (rmw_data),
      .o_rmw_bad        (rmw_bad),
      .o_maint_valid    (maint_valid),
      .o_maint_data     (maint_data),
      .o_ecc_event      (ecc_event),
      .o_ecc_corr_inc   (ecc_corr_inc),
      .o_ecc_uncorr_inc (ecc_uncorr_inc),
      .o_gate_error     (gate_error),
      .o_rd_inflight    (rd_inflight)
  );

  // PHY interface register, as in cou_phy_if
  logic       phy_wvalid;
  logic       phy_wphase;
  phy_data_t  phy_wdata;
  word_mask_t phy_wmask;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phy_wvalid <= 1'b0;
    end else begin
      phy_wvalid <= wdata_valid;
    end
    phy_wphase <= wdata_phase;
    phy_wdata  <= wdata;
    phy_wmask  <= wmask;
  end

  // ===========================================================================
  // Testbench state
  // ===========================================================================
  typedef struct {
    int         cycle;
    bit         phase;
    phy_data_t  data;
    word_mask_t mask;
    int         block;
    bit         merge;
    int         rmw;
    word_mask_t poison;
  } launch_exp_t;

  typedef struct {
    rtag_kind_e kind;
    int         block;
    int         src;
    int         slot;
    int         rmw;
    int         cmd_cycle;
    int         out_cycle;
    bit         gate;
    axi_data_t  data;
    phy_data_t  raw;
    word_mask_t bad;
    int         corr;
    int         uncorr;
    bit         event_valid;
    int         event_word;
    ref_check_t event_syndrome;
    bit         event_uncorr;
  } read_exp_t;

  typedef struct {
    int block;
    int slot;
    int req;
    bit merge;
    int rmw;
  } write_op_t;

  typedef struct {
    int        slot;
    axi_data_t data;
    axi_strb_t strb;
  } slot_write_t;

  typedef struct {
    int                cycle;
    logic [WORD_W-1:0] data;
  } lane_beat_t;

  string       test_name;
  int          cyc;
  int          errors;
  int          seed_draws;

  // Configuration
  int          cfg_wl;
  int          cfg_rl;
  int          cfg_rd_lat;
  int          cfg_skew         [ NUM_LANES];
  bit          cfg_ecc;
  int          cfg_ops;
  int          pct_write;
  int          pct_rmw;
  int          pct_maint;
  int          pct_err;
  int          pct_double;
  int          pct_gate;
  int          pct_idle;
  bit          gate_edge;
  bit          lat_exact;
  int          reset_at_op;
  int          req_batch;

  // DRAM model
  phy_data_t   mem              [NUM_BLOCKS];
  bank_t       blk_bank         [NUM_BLOCKS];
  row_t        blk_row          [NUM_BLOCKS];
  col_t        blk_col          [NUM_BLOCKS];
  bit          blk_busy         [NUM_BLOCKS];
  word_mask_t  blk_poison       [NUM_BLOCKS];

  // Slots and merge data
  axi_data_t   slot_data        [  WB_SLOTS];
  axi_strb_t   slot_strb        [  WB_SLOTS];
  bit          slot_busy        [  WB_SLOTS];
  int          slot_ready_at    [  WB_SLOTS];
  bit          slot_written     [  WB_SLOTS];
  int          req_next         [  NUM_REQS];
  slot_write_t req_queue        [  NUM_REQS] [$];
  bit          req_holding      [  NUM_REQS];
  int          req_wait         [  NUM_REQS];
  bit          rmw_busy         [ RMW_SLOTS];
  bit          rmw_have         [ RMW_SLOTS];
  axi_data_t   rmw_exp_data     [ RMW_SLOTS];
  word_mask_t  rmw_exp_bad      [ RMW_SLOTS];

  // Expectations
  write_op_t   write_ops        [         $];
  launch_exp_t launch_exp       [         $];
  int          free_exp         [         $];
  read_exp_t   read_exp         [         $];
  lane_beat_t  lane_queue       [ NUM_LANES] [$];
  int          lane_last        [ NUM_LANES];

  // Command spacing
  int          last_cmd_cycle;
  bit          last_cmd_phase;
  int          reads_allowed_at;
  int          garbage_until;
  int          last_release;

  // Coverage of the scenario
  int          n_writes;
  int          n_partial_words;
  int          n_merges;
  int          n_poison_written;
  int          n_poison_read;
  int          n_reads;
  int          n_corrected;
  int          n_uncorrectable;
  int          n_gate;
  int          n_maint;
  int          n_rmw_reads;
  int          n_resets;
  int          n_garbage;
  int          n_at_lat;
  int          n_before_lat;
  int          n_at_gate;
  int          n_past_gate;
  int          n_restaged;

  // ===========================================================================
  // Helpers
  // ===========================================================================
  function automatic void fail(string msg);
    errors++;
    $error("[%0d] %s", cyc, msg);
    if (errors > 20) begin
      $fatal(1, "too many errors");
    end
  endfunction

  function automatic bit chance(int percent);
    return ($urandom_range(99) < percent);
  endfunction

  `include "tb_datapath_tests.svh"
  `include "tb_datapath_stimulus.svh"
  `include "tb_datapath_issue.svh"
  `include "tb_datapath_checks.svh"
  `include "tb_datapath_sequence.svh"

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    errors           = 0;
    cyc              = 0;
    ops_done         = 0;
    readback_next    = 0;
    last_cmd_cycle   = -10;
    last_cmd_phase   = 1'b0;
    garbage_until    = 0;
    last_release     = 0;
    reads_allowed_at = RECOVERY_CYCLES;
    n_writes         = 0;
    n_partial_words  = 0;
    n_merges         = 0;
    n_poison_written = 0;
    n_poison_read    = 0;
    n_reads          = 0;
    n_corrected      = 0;
    n_uncorrectable  = 0;
    n_gate           = 0;
    n_maint          = 0;
    n_rmw_reads      = 0;
    n_resets         = 0;
    n_garbage        = 0;
    n_at_lat         = 0;
    n_before_lat     = 0;
    n_at_gate        = 0;
    n_past_gate      = 0;
    n_restaged       = 0;
    for (int l = 0; l < NUM_LANES; l++) lane_last[l] = 0;
    for (int r = 0; r < NUM_REQS; r++) begin
      req_next[r]    = 0;
      req_holding[r] = 1'b0;
      req_wait[r]    = 0;
    end

    codec_data     = '0;
    codec_check_in = '0;
    phy_valid      = '0;
    phy_rdata      = '0;
    rst_n          = 1'b0;
    drive_idle();

    secded_ref::build();
    if (secded_ref::spot_errors() != 0)
      $fatal(1, "reference matrix disagrees with the typed values");

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    configure();
    wl     = short_tck_t'(cfg_wl);
    rd_lat = RDLAT_W'(cfg_rd_lat);
    ecc_en = cfg_ecc;
    init_memory();

    if (test_name == "codec") begin
      n_codec_built   = 0;
      n_codec_checked = 0;
      run_codec();
      $display("codec: %0d vectors built, %0d checked", n_codec_built, n_codec_checked);
      if (n_codec_checked != n_codec_built || n_codec_built == 0) fail("codec vectors lost");
    end else begin
      enter_reset(4);
      while (step != STEP_DONE) begin
        tick();
      end
      report();
    end

    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
