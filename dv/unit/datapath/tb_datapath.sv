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

  function automatic logic [7:0] word_strobes(strb_kind_e kind);
    logic [7:0] strobes;
    case (kind)
      STRB_EMPTY: strobes = 8'h00;
      STRB_FULL:  strobes = 8'hFF;
      default: begin
        strobes = 8'($urandom_range(254, 1));
      end
    endcase
    return strobes;
  endfunction

  // Strobes of a piece; with_partial forces at least one partial word
  function automatic axi_strb_t random_strobes(bit allow_partial, bit with_partial);
    axi_strb_t  strb;
    strb_kind_e kind;
    int         forced;
    forced = $urandom_range(NUM_WORDS - 1);
    for (int w = 0; w < NUM_WORDS; w++) begin
      int pick;
      pick = $urandom_range(99);
      if (pick < 15) begin
        kind = STRB_EMPTY;
      end else if (pick < 55 || !allow_partial) begin
        kind = STRB_FULL;
      end else begin
        kind = STRB_PARTIAL;
      end
      if (with_partial && w == forced) begin
        kind = STRB_PARTIAL;
      end
      strb[8*w+:8] = word_strobes(kind);
    end
    return strb;
  endfunction

  function automatic int free_block();
    int start;
    start = $urandom_range(NUM_BLOCKS - 1);
    for (int k = 0; k < NUM_BLOCKS; k++) begin
      int b;
      b = (start + k) % NUM_BLOCKS;
      if (!blk_busy[b]) begin
        return b;
      end
    end
    return -1;
  endfunction

  function automatic int free_rmw();
    for (int k = 0; k < RMW_SLOTS; k++) begin
      if (!rmw_busy[k]) begin
        return k;
      end
    end
    return -1;
  endfunction

  function automatic int free_slot_of(int req);
    for (int k = 0; k < REQ_SLOTS; k++) begin
      int s;
      s = req * WB_PORT_SLOTS + (req_next[req] + k) % WB_PORT_SLOTS;
      if (!slot_busy[s]) begin
        req_next[req] = (req_next[req] + k + 1) % WB_PORT_SLOTS;
        return s;
      end
    end
    return -1;
  endfunction

  // ===========================================================================
  // Configuration
  // ===========================================================================
  task automatic configure();
    int value;
    cfg_wl      = 10;
    cfg_rl      = 14;
    cfg_ecc     = 1'b1;
    cfg_ops     = 400;
    pct_write   = 35;
    pct_rmw     = 0;
    pct_maint   = 0;
    pct_err     = 0;
    pct_double  = 30;
    pct_gate    = 0;
    pct_idle    = 20;
    gate_edge   = 1'b0;
    lat_exact   = 1'b0;
    reset_at_op = -1;
    req_batch   = 1;
    for (int l = 0; l < NUM_LANES; l++) begin
      cfg_skew[l] = 0;
    end

    case (test_name)
      "codec": begin
      end
      "arbitration": begin
        pct_write = 100;
        pct_idle  = 0;
        req_batch = 4;
      end
      "write_basic": begin
        pct_write = 60;
      end
      "write_wl": begin
        pct_write = 60;
        pct_idle  = 5;
      end
      "read_skew": begin
        pct_write = 20;
        pct_idle  = 5;
        for (int l = 0; l < NUM_LANES; l++) begin
          cfg_skew[l] = $urandom_range(7);
        end
      end
      "ecc_errors": begin
        pct_write = 20;
        pct_err   = 40;
      end
      "ecc_off": begin
        cfg_ecc   = 1'b0;
        pct_write = 30;
        pct_rmw   = 15;
        pct_err   = 40;
      end
      "rmw": begin
        pct_write = 30;
        pct_rmw   = 40;
      end
      "poison": begin
        pct_write  = 30;
        pct_rmw    = 50;
        pct_err    = 60;
        pct_double = 70;
      end
      "maint": begin
        pct_maint = 40;
        pct_err   = 30;
      end
      "gate": begin
        pct_write = 20;
        pct_rmw   = 10;
        pct_gate  = 6;
        pct_idle  = 10;
        for (int l = 0; l < NUM_LANES; l++) begin
          cfg_skew[l] = $urandom_range(3);
        end
      end
      // RL odd puts phase 1 lanes exactly at c + RD_LAT and phase 0 lanes a
      // cycle earlier
      "release_edge": begin
        cfg_rl    = 15;
        lat_exact = 1'b1;
        pct_write = 20;
        pct_idle  = 10;
        for (int l = 0; l < NUM_LANES; l++) begin
          cfg_skew[l] = $urandom_range(7);
        end
      end
      // The late lane lands exactly at c + RD_LAT + 8 or one cycle after it
      "gate_edge": begin
        pct_write = 20;
        pct_rmw   = 10;
        pct_gate  = 25;
        pct_idle  = 10;
        gate_edge = 1'b1;
        for (int l = 0; l < NUM_LANES; l++) begin
          cfg_skew[l] = $urandom_range(3);
        end
      end
      "reset": begin
        pct_write   = 40;
        pct_rmw     = 15;
        pct_err     = 20;
        pct_idle    = 5;
        reset_at_op = 150;
        for (int l = 0; l < NUM_LANES; l++) begin
          cfg_skew[l] = $urandom_range(5);
        end
      end
      "random": begin
        pct_write = 35;
        pct_rmw   = 20;
        pct_maint = 10;
        pct_err   = 25;
        pct_gate  = 2;
        pct_idle  = 10;
        cfg_ops   = 1000;
        for (int l = 0; l < NUM_LANES; l++) begin
          cfg_skew[l] = $urandom_range(7);
        end
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    if ($value$plusargs("WL=%d", value)) cfg_wl = value;
    if ($value$plusargs("RL=%d", value)) cfg_rl = value;
    if ($value$plusargs("OPS=%d", value)) cfg_ops = value;

    // RD_LAT covers the latest lane, with a random margin
    value = 0;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (cfg_skew[l] > value) value = cfg_skew[l];
    end
    cfg_rd_lat = (1 + cfg_rl) / 2 + 2 + value + (lat_exact ? 0 : $urandom_range(3));
    if ($value$plusargs("RD_LAT=%d", value)) cfg_rd_lat = value;
    if (cfg_rd_lat >= (1 << RDLAT_W)) $fatal(1, "RD_LAT %0d out of range", cfg_rd_lat);

    $display("test %s: WL %0d RL %0d RD_LAT %0d ECC %0d ops %0d", test_name, cfg_wl, cfg_rl,
             cfg_rd_lat, cfg_ecc, cfg_ops);
    $write("lane skews:");
    for (int l = 0; l < NUM_LANES; l++) $write(" %0d", cfg_skew[l]);
    $display("");
  endtask

  // ===========================================================================
  // Codec test
  // ===========================================================================
  typedef struct {
    logic [WORD_W-1:0]  data;
    logic [CHECK_W-1:0] check;
    logic [WORD_W-1:0]  expect_data;
    bit                 expect_corr;
    bit                 expect_uncorr;
    string              what;
  } codec_vector_t;

  codec_vector_t codec_vectors   [$];
  int            n_codec_built;
  int            n_codec_checked;

  function automatic void add_codec_vector(logic [CODE_W-1:0] code, logic [WORD_W-1:0] expect_data,
                                           bit expect_corr, bit expect_uncorr, string what);
    codec_vector_t vector;
    vector.data          = code[WORD_W-1:0];
    vector.check         = code[CODE_W-1:WORD_W];
    vector.expect_data   = expect_data;
    vector.expect_corr   = expect_corr;
    vector.expect_uncorr = expect_uncorr;
    vector.what          = what;
    codec_vectors.push_back(vector);
    n_codec_built++;
  endfunction

  // Every single-bit error, random double-bit errors and the poisoned check
  // byte of each random word
  function automatic void build_codec_vectors();
    int n_single;
    int n_double;
    n_single = 0;
    n_double = 0;
    for (int n = 0; n < CODEC_WORDS; n++) begin
      logic [WORD_W-1:0] data;
      logic [CODE_W-1:0] code;
      data = {$urandom, $urandom};
      if (n == 0) data = '0;
      if (n == 1) data = '1;
      code = {secded_ref::encode(data), data};
      add_codec_vector(code, data, 1'b0, 1'b0, "clean word");
      for (int i = 0; i < CODE_W; i++) begin
        add_codec_vector(code ^ (CODE_W'(1) << i), data, 1'b1, 1'b0, $sformatf(
                         "single error at bit %0d", i));
        n_single++;
      end
      for (int k = 0; k < 12; k++) begin
        int                a;
        int                b;
        logic [CODE_W-1:0] flipped;
        a = $urandom_range(CODE_W - 1);
        b = $urandom_range(CODE_W - 2);
        if (b >= a) b++;
        flipped = code ^ (CODE_W'(1) << a) ^ (CODE_W'(1) << b);
        add_codec_vector(flipped, flipped[WORD_W-1:0], 1'b0, 1'b1, $sformatf(
                         "double error at bits %0d %0d", a, b));
        n_double++;
      end
      add_codec_vector(code ^ {8'h03, 64'h0}, data, 1'b0, 1'b1, "poisoned check byte");
    end
    $display("codec: %0d words, %0d single and %0d double errors", CODEC_WORDS, n_single, n_double);
  endfunction

  function automatic void check_codec(codec_vector_t vector);
    ref_result_t result;
    result = secded_ref::decode(vector.data, vector.check);
    if (result.data != vector.expect_data || result.corrected != vector.expect_corr
        || result.uncorrectable != vector.expect_uncorr) begin
      fail($sformatf("reference model disagrees with the code on %s", vector.what));
    end
    if (!vector.expect_corr && !vector.expect_uncorr && codec_check != vector.check) begin
      fail($sformatf("encode %h: check %h, expected %h", vector.data, codec_check, vector.check));
    end
  endfunction

  function automatic void check_codec_output(codec_vector_t vector);
    ref_result_t result;
    n_codec_checked++;
    result = secded_ref::decode(vector.data, vector.check);
    if (codec_out_data != vector.expect_data) begin
      fail($sformatf("%s: data %h, expected %h", vector.what, codec_out_data, vector.expect_data));
    end
    if (codec_corrected != vector.expect_corr || codec_uncorrectable != vector.expect_uncorr) begin
      fail($sformatf(
           "%s: corrected %0d uncorrectable %0d, expected %0d %0d",
           vector.what,
           codec_corrected,
           codec_uncorrectable,
           vector.expect_corr,
           vector.expect_uncorr
           ));
    end
    if (codec_syndrome != result.syndrome) begin
      fail($sformatf("%s: syndrome %h, expected %h", vector.what, codec_syndrome, result.syndrome));
    end
    if (codec_out_check != vector.check) begin
      fail($sformatf("%s: check passed through as %h", vector.what, codec_out_check));
    end
  endfunction

  // One vector a cycle; the decoder answers two cycles later
  task automatic run_codec();
    codec_vector_t in_flight      [$];
    int            in_flight_cycle[$];
    int            n;
    build_codec_vectors();
    n = 0;
    while (codec_vectors.size() != 0 || in_flight.size() != 0) begin
      @(negedge clk);
      n++;
      if (n > WATCHDOG) $fatal(1, "cycle watchdog expired");
      if (in_flight.size() != 0 && in_flight_cycle[0] + 2 == n) begin
        void'(in_flight_cycle.pop_front());
        check_codec_output(in_flight.pop_front());
      end
      if (codec_vectors.size() != 0) begin
        codec_vector_t vector;
        vector         = codec_vectors.pop_front();
        codec_data     = vector.data;
        codec_check_in = vector.check;
        #1;
        check_codec(vector);
        in_flight.push_back(vector);
        in_flight_cycle.push_back(n);
      end
    end
  endtask

  // ===========================================================================
  // Command issue
  // ===========================================================================
  function automatic bit pick_phase();
    bit phase;
    phase = 1'($urandom_range(1));
    // Column commands are at least 2 tCK apart
    if (last_cmd_cycle == cyc - 1 && last_cmd_phase) begin
      phase = 1'b1;
    end
    last_cmd_cycle = cyc;
    last_cmd_phase = phase;
    return phase;
  endfunction

  task automatic issue_write(int index);
    write_op_t   op;
    launch_exp_t exp;
    axi_data_t   merged;
    int          tck;
    op = write_ops[index];
    write_ops.delete(index);

    wr_issue_valid     = 1'b1;
    wr_issue_phase     = pick_phase();
    wr_issue_tag       = '0;
    wr_issue_tag.slot  = wb_slot_t'(op.slot);
    wr_issue_tag.src   = req_id_t'(op.req);
    wr_issue_tag.merge = op.merge;
    wr_issue_tag.rmw   = rmw_idx_t'(op.rmw);
    for (int w = 0; w < NUM_WORDS; w++) begin
      wr_issue_tag.word_en[w] = (slot_strb[op.slot][8*w+:8] != 8'h00);
    end

    tck        = 2 * cyc + int'(wr_issue_phase) + cfg_wl;
    exp.cycle  = tck / 2 + 1;
    exp.phase  = 1'(tck % 2);
    exp.block  = op.block;
    exp.merge  = op.merge;
    exp.rmw    = op.rmw;
    exp.poison = '0;
    for (int b = 0; b < AXI_STRB_W; b++) begin
      if (slot_strb[op.slot][b] || !op.merge) begin
        merged[8*b+:8] = slot_data[op.slot][8*b+:8];
      end else begin
        merged[8*b+:8] = rmw_exp_data[op.rmw][8*b+:8];
      end
    end
    exp.data = secded_ref::encode_burst(merged);
    for (int w = 0; w < NUM_WORDS; w++) begin
      logic [7:0] strobes;
      strobes     = slot_strb[op.slot][8*w+:8];
      exp.mask[w] = (strobes == 8'h00);
      if (strobes != 8'h00 && strobes != 8'hFF) begin
        n_partial_words++;
        if (cfg_ecc && op.merge && rmw_exp_bad[op.rmw][w]) begin
          exp.data[CODE_W*w+WORD_W+:CHECK_W] ^= 8'h03;
          exp.poison[w] = 1'b1;
          n_poison_written++;
        end
      end
    end
    if (op.merge) n_merges++;
    n_writes++;
    launch_exp.push_back(exp);
    free_exp.push_back(op.slot);
  endtask

  function automatic void issue_read(rtag_kind_e kind, int block, int rmw, bit inject);
    read_exp_t exp;
    phy_data_t raw;
    int        c;
    int        p;
    int        latest;
    int        late_lane;
    int        extra;
    int        release_at;

    rd_issue_valid    = 1'b1;
    p                 = int'(pick_phase());
    rd_issue_tag      = '0;
    rd_issue_tag.kind = kind;
    rd_issue_tag.src  = req_id_t'($urandom_range(NUM_PORTS - 1));
    rd_issue_tag.slot = rb_slot_t'($urandom_range(RB_SLOTS - 1));
    rd_issue_tag.rmw  = rmw_idx_t'(rmw);
    rd_issue_tag.bank = blk_bank[block];
    rd_issue_tag.row  = blk_row[block];
    rd_issue_tag.col  = blk_col[block];

    c                 = cyc + 1;
    exp.kind          = kind;
    exp.block         = block;
    exp.src           = int'(rd_issue_tag.src);
    exp.slot          = int'(rd_issue_tag.slot);
    exp.rmw           = rmw;
    exp.cmd_cycle     = c;

    // Injected errors on the returned copy only
    raw               = mem[block];
    for (int w = 0; w < NUM_WORDS; w++) begin
      if (inject && chance(pct_err)) begin
        int a;
        int b;
        a = $urandom_range(CODE_W - 1);
        raw[CODE_W*w+a] = ~raw[CODE_W*w+a];
        if (chance(pct_double)) begin
          b = $urandom_range(CODE_W - 2);
          if (b >= a) b++;
          raw[CODE_W*w+b] = ~raw[CODE_W*w+b];
        end
      end
    end

    // Lane arrivals, kept in order on each lane
    late_lane = (inject && chance(pct_gate)) ? $urandom_range(NUM_LANES - 1) : -1;
    latest    = 0;
    for (int l = 0; l < NUM_LANES; l++) begin
      lane_beat_t beat;
      int         arrival;
      arrival = c + (p + cfg_rl) / 2 + 2 + cfg_skew[l];
      if (l == late_lane) begin
        // From one cycle before the gate deadline to a few cycles after it
        extra = cfg_rd_lat + GATE_SLACK - 1 - (arrival - c) + $urandom_range(7);
        if (gate_edge) extra = cfg_rd_lat + GATE_SLACK - (arrival - c) + $urandom_range(1);
        arrival = arrival + extra;
      end
      if (arrival <= lane_last[l]) begin
        arrival = lane_last[l] + 1;
      end
      // Lane lands in the release cycle of the read before, whose own lane
      // came a cycle earlier and is still at the input
      if (lane_last[l] == last_release - 1 && arrival == last_release) n_restaged++;
      lane_last[l] = arrival;
      if (arrival - c > latest) latest = arrival - c;
      beat.cycle = arrival;
      for (int w = 0; w < NUM_WORDS; w++) begin
        beat.data[8*w+:8] = raw[CODE_W*w+8*l+:8];
      end
      lane_queue[l].push_back(beat);
    end
    exp.gate   = (latest > cfg_rd_lat + GATE_SLACK);

    // Release at RD_LAT, at the last lane, or at the gate deadline
    release_at = c + cfg_rd_lat;
    if (exp.gate) release_at = c + cfg_rd_lat + GATE_SLACK;
    else if (c + latest > release_at) release_at = c + latest;
    if (release_at <= last_release) release_at = last_release + 1;
    else if (latest == cfg_rd_lat) n_at_lat++;
    else if (latest < cfg_rd_lat) n_before_lat++;
    else if (latest == cfg_rd_lat + GATE_SLACK) n_at_gate++;
    else if (latest == cfg_rd_lat + GATE_SLACK + 1) n_past_gate++;
    last_release  = release_at;
    exp.out_cycle = release_at + READ_OUT_DELAY;

    // Lanes missing at the gate deadline read as zero
    if (exp.gate) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        if (lane_queue[l][$].cycle > c + cfg_rd_lat + GATE_SLACK) begin
          for (int w = 0; w < NUM_WORDS; w++) begin
            raw[CODE_W*w+8*l+:8] = '0;
          end
        end
      end
    end

    // Expected result
    exp.raw         = raw;
    exp.corr        = 0;
    exp.uncorr      = 0;
    exp.event_valid = 1'b0;
    exp.event_word  = 0;
    exp.bad         = '0;
    for (int w = 0; w < NUM_WORDS; w++) begin
      ref_result_t result;
      exp.data[WORD_W*w+:WORD_W] = raw[CODE_W*w+:WORD_W];
      if (cfg_ecc && kind != RTAG_MAINT && !exp.gate) begin
        result = secded_ref::decode(raw[CODE_W*w+:WORD_W], raw[CODE_W*w+WORD_W+:CHECK_W]);
        exp.data[WORD_W*w+:WORD_W] = result.data;
        exp.bad[w] = result.uncorrectable;
        if (result.corrected) exp.corr++;
        if (result.uncorrectable) exp.uncorr++;
        if ((result.corrected || result.uncorrectable) && !exp.event_valid) begin
          exp.event_valid    = 1'b1;
          exp.event_word     = w;
          exp.event_syndrome = result.syndrome;
          exp.event_uncorr   = result.uncorrectable;
        end
      end
    end
    if (exp.gate) exp.bad = '1;
    if (kind != RTAG_MAINT && !exp.gate && cfg_ecc) begin
      for (int w = 0; w < NUM_WORDS; w++) begin
        if (blk_poison[block][w] && raw[CODE_W*w+:CODE_W] == mem[block][CODE_W*w+:CODE_W]) begin
          n_poison_read++;
          if (!exp.bad[w]) fail("reference does not see a poisoned word as uncorrectable");
        end
      end
    end
    read_exp.push_back(exp);
    n_reads++;
  endfunction

  // ===========================================================================
  // New operations
  // ===========================================================================
  // Returns the block of the RMW read to issue, or -1
  function automatic int start_write(bit rmw_op, output int rmw);
    write_op_t   op;
    slot_write_t piece;
    int          block;
    int          req;
    int          slot;
    int          k;
    rmw   = 0;
    block = free_block();
    req   = $urandom_range(NUM_REQS - 1);
    slot  = free_slot_of(req);
    k     = rmw_op ? free_rmw() : 0;
    if (block < 0 || slot < 0 || k < 0) return -1;

    blk_busy[block]    = 1'b1;
    slot_busy[slot]    = 1'b1;
    slot_written[slot] = 1'b0;
    piece.slot         = slot;
    piece.data         = secded_ref::random_data();
    piece.strb         = random_strobes(rmw_op, rmw_op);
    req_queue[req].push_back(piece);

    op.block = block;
    op.slot  = slot;
    op.req   = req;
    op.merge = rmw_op;
    op.rmw   = k;
    write_ops.push_back(op);

    if (rmw_op) begin
      rmw_busy[k] = 1'b1;
      rmw_have[k] = 1'b0;
      rmw         = k;
      n_rmw_reads++;
      return block;
    end
    return -1;
  endfunction

  function automatic int ready_write();
    foreach (write_ops[i]) begin
      if (slot_written[write_ops[i].slot] && cyc >= slot_ready_at[write_ops[i].slot]
          && (!write_ops[i].merge || rmw_have[write_ops[i].rmw])) begin
        return i;
      end
    end
    return -1;
  endfunction

  // One command at most per cycle
  task automatic stimulus(bit new_ops, bit readback);
    int         w;
    int         block;
    int         rmw;
    rtag_kind_e kind;
    block = -1;
    rmw   = 0;
    kind  = RTAG_CLIENT;
    w     = ready_write();

    if (readback) begin
      // Every block once, clean
      if (!(last_cmd_cycle == cyc - 1 && last_cmd_phase) && readback_next < NUM_BLOCKS) begin
        block = readback_next;
        readback_next++;
      end
    end else if (w >= 0 && chance(70)) begin
      issue_write(w);
    end else if (new_ops && ops_done < cfg_ops && cyc >= reads_allowed_at && !chance(
            pct_idle
        )) begin
      if (chance(pct_rmw)) begin
        block = start_write(1'b1, rmw);
        kind  = RTAG_RMW;
        ops_done++;
      end else if (chance(pct_write)) begin
        void'(start_write(1'b0, rmw));
        ops_done++;
      end else begin
        block = free_block();
        if (block >= 0) begin
          kind = chance(pct_maint) ? RTAG_MAINT : RTAG_CLIENT;
          if (kind == RTAG_MAINT) n_maint++;
          ops_done++;
        end
      end
    end

    if (block >= 0) begin
      issue_read(kind, block, rmw, !readback);
    end
  endtask

  // ===========================================================================
  // Slot writes from the requesters
  // ===========================================================================
  task automatic drive_requesters();
    for (int r = 0; r < NUM_REQS; r++) begin
      // A requester starts once it has req_batch pieces, so they contend
      if (req_batch > 1 && (req_queue[r].size() >= req_batch
                            || (step != STEP_RUN && req_queue[r].size() != 0))) begin
        req_holding[r] = 1'b1;
      end
      if (req_queue[r].size() != 0 && (req_holding[r] || chance(70) && req_batch == 1)) begin
        req_holding[r] = 1'b1;
        wr_valid[r] = 1'b1;
        wr_slot[r] = wb_slot_t'(req_queue[r][0].slot);
        wr_data[r] = req_queue[r][0].data;
        wr_strb[r] = req_queue[r][0].strb;
      end else begin
        wr_valid[r] = 1'b0;
        wr_slot[r]  = wb_slot_t'(r * WB_PORT_SLOTS);
        wr_data[r]  = secded_ref::random_data();
        wr_strb[r]  = '0;
      end
    end
  endtask

  task automatic sample_requesters();
    for (int r = 0; r < NUM_REQS; r++) begin
      // Round robin serves a waiting requester within NUM_REQS grants
      if (wr_valid[r] && !wr_ready[r]) begin
        req_wait[r]++;
        if (req_wait[r] >= NUM_REQS)
          fail($sformatf("requester %0d waited %0d cycles", r, req_wait[r]));
      end else begin
        req_wait[r] = 0;
      end
      if (wr_ready[r] && !wr_valid[r]) fail($sformatf("ready %0d without valid", r));
      if (wr_valid[r] && wr_ready[r]) begin
        slot_write_t piece;
        piece                     = req_queue[r].pop_front();
        req_holding[r]            = (req_queue[r].size() != 0) && (req_batch > 1);
        slot_data[piece.slot]     = piece.data;
        slot_strb[piece.slot]     = piece.strb;
        slot_written[piece.slot]  = 1'b1;
        slot_ready_at[piece.slot] = cyc + 2;
      end
    end
    if ($countones(wr_ready) > 1) fail("more than one requester granted");
  endtask

  // ===========================================================================
  // PHY read lanes
  // ===========================================================================
  task automatic drive_lanes();
    phy_valid = '0;
    phy_rdata = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (lane_queue[l].size() != 0 && lane_queue[l][0].cycle < cyc) begin
        fail($sformatf("lane %0d beat missed its cycle", l));
        void'(lane_queue[l].pop_front());
      end
      if (lane_queue[l].size() != 0 && lane_queue[l][0].cycle == cyc) begin
        lane_beat_t beat;
        beat         = lane_queue[l].pop_front();
        phy_valid[l] = 1'b1;
        for (int w = 0; w < NUM_WORDS; w++) begin
          phy_rdata[CODE_W*w+8*l+:8] = beat.data[8*w+:8];
        end
      end else if (cyc < garbage_until && chance(20)) begin
        // Data of reads issued before the reset
        phy_valid[l] = 1'b1;
        for (int w = 0; w < NUM_WORDS; w++) begin
          phy_rdata[CODE_W*w+8*l+:8] = 8'($urandom);
        end
        n_garbage++;
      end
    end
  endtask

  // ===========================================================================
  // Monitors
  // ===========================================================================
  task automatic check_reads();
    int outputs;
    outputs = int'(rb_valid) + int'(rmw_valid) + int'(maint_valid);
    if (outputs > 1) fail("more than one read output in a cycle");

    if (outputs == 0) begin
      if (ecc_event.valid) fail("ECC event without a read output");
      if (ecc_corr_inc != 0 || ecc_uncorr_inc != 0) fail("ECC counts without a read output");
      if (gate_error) fail("gate error without a read output");
      if (read_exp.size() != 0 && cyc > read_exp[0].out_cycle) begin
        fail($sformatf(
             "read of block %0d issued at %0d never returned",
             read_exp[0].block,
             read_exp[0].cmd_cycle
             ));
        void'(read_exp.pop_front());
      end
      return;
    end

    if (read_exp.size() == 0) begin
      fail("read output with no read outstanding");
      return;
    end

    begin
      read_exp_t exp;
      exp = read_exp.pop_front();
      if (cyc != exp.out_cycle) begin
        fail($sformatf(
             "read of block %0d out at cycle %0d, expected %0d", exp.block, cyc, exp.out_cycle));
      end
      case (exp.kind)
        RTAG_CLIENT: begin
          if (!rb_valid) fail("client read routed elsewhere");
          else begin
            if (int'(rb_port) != exp.src || int'(rb_slot) != exp.slot) fail("client tag wrong");
            if (rb_err != (exp.bad != '0))
              fail($sformatf("rb_err %0d, expected %0d", rb_err, exp.bad != '0));
            if (rb_data != exp.data) begin
              fail($sformatf("client data of block %0d wrong", exp.block));
            end
          end
        end
        RTAG_RMW: begin
          if (!rmw_valid) fail("RMW read routed elsewhere");
          else begin
            if (int'(rmw_idx) != exp.rmw) fail("RMW index wrong");
            if (rmw_bad != exp.bad) fail($sformatf("rmw_bad %b, expected %b", rmw_bad, exp.bad));
            if (rmw_data != exp.data) fail("RMW data wrong");
          end
          rmw_have[exp.rmw]     = 1'b1;
          rmw_exp_data[exp.rmw] = exp.data;
          rmw_exp_bad[exp.rmw]  = exp.bad;
        end
        default: begin
          if (!maint_valid) fail("maintenance read routed elsewhere");
          else if (maint_data != exp.raw) fail("maintenance data wrong");
        end
      endcase

      if (gate_error != exp.gate)
        fail($sformatf("gate_error %0d, expected %0d", gate_error, exp.gate));
      if (int'(ecc_corr_inc) != exp.corr || int'(ecc_uncorr_inc) != exp.uncorr) begin
        fail($sformatf(
             "ECC counts %0d/%0d, expected %0d/%0d",
             ecc_corr_inc,
             ecc_uncorr_inc,
             exp.corr,
             exp.uncorr
             ));
      end
      if (ecc_event.valid != exp.event_valid) begin
        fail($sformatf("ECC event valid %0d, expected %0d", ecc_event.valid, exp.event_valid));
      end else if (exp.event_valid) begin
        if (ecc_event.pc != 1'b1 || ecc_event.bank != blk_bank[exp.block]
            || ecc_event.row != blk_row[exp.block] || ecc_event.col != blk_col[exp.block]) begin
          fail("ECC event address wrong");
        end
        if (int'(ecc_event.word) != exp.event_word || ecc_event.syndrome != exp.event_syndrome
            || ecc_event.uncorrectable != exp.event_uncorr) begin
          fail($sformatf(
               "ECC event word %0d syndrome %h uncorr %0d, expected %0d %h %0d",
               ecc_event.word,
               ecc_event.syndrome,
               ecc_event.uncorrectable,
               exp.event_word,
               exp.event_syndrome,
               exp.event_uncorr
               ));
        end
      end
      n_corrected += exp.corr;
      n_uncorrectable += exp.uncorr;
      if (exp.gate) n_gate++;
    end
  endtask

  // A write is in flight from the cycle after its issue until the cycle
  // before its data is at the PHY, and a read from its command cycle until
  // its burst is released from the tag queue.
  int n_inflight_checks;

  task automatic check_inflight();
    bit expect_wr;
    bit expect_rd;
    expect_wr = 1'b0;
    expect_rd = 1'b0;
    foreach (launch_exp[i]) if (launch_exp[i].cycle > cyc) expect_wr = 1'b1;
    foreach (read_exp[i]) begin
      if ((read_exp[i].cmd_cycle <= cyc) && (read_exp[i].out_cycle - READ_OUT_DELAY >= cyc)) begin
        expect_rd = 1'b1;
      end
    end
    n_inflight_checks++;
    if (wr_inflight !== expect_wr) begin
      fail($sformatf("write in flight %b, expected %b", wr_inflight, expect_wr));
    end
    if (rd_inflight !== expect_rd) begin
      fail($sformatf("read in flight %b, expected %b", rd_inflight, expect_rd));
    end
  endtask

  task automatic check_writes();
    if (free_valid) begin
      if (free_exp.size() == 0) fail("slot freed with no write outstanding");
      else begin
        int slot;
        slot = free_exp.pop_front();
        if (int'(free_slot) != slot)
          fail($sformatf("freed slot %0d, expected %0d", free_slot, slot));
        slot_busy[slot] = 1'b0;
      end
    end

    if (phy_wvalid) begin
      launch_exp_t exp;
      if (launch_exp.size() == 0) begin
        fail("write data at the PHY with no write outstanding");
        return;
      end
      exp = launch_exp.pop_front();
      if (cyc != exp.cycle)
        fail($sformatf("write data at cycle %0d, expected %0d", cyc, exp.cycle));
      if (phy_wphase != exp.phase) fail("write data phase wrong");
      if (phy_wmask != exp.mask) fail($sformatf("wmask %b, expected %b", phy_wmask, exp.mask));
      if (free_exp.size() != 0 && free_exp[0] == -1) fail("free order broken");
      for (int w = 0; w < NUM_WORDS; w++) begin
        if (!exp.mask[w]) begin
          if (phy_wdata[CODE_W*w+:CODE_W] != exp.data[CODE_W*w+:CODE_W]) begin
            fail($sformatf(
                 "write word %0d of block %0d: %h, expected %h",
                 w,
                 exp.block,
                 phy_wdata[CODE_W*w+:CODE_W],
                 exp.data[CODE_W*w+:CODE_W]
                 ));
          end
          mem[exp.block][CODE_W*w+:CODE_W] = phy_wdata[CODE_W*w+:CODE_W];
          blk_poison[exp.block][w]         = exp.poison[w];
        end
      end
      blk_busy[exp.block] = 1'b0;
      if (exp.merge) rmw_busy[exp.rmw] = 1'b0;
    end else if (launch_exp.size() != 0 && launch_exp[0].cycle < cyc) begin
      fail($sformatf("write data for cycle %0d missing", launch_exp[0].cycle));
      void'(launch_exp.pop_front());
    end
  endtask

  // ===========================================================================
  // Reset
  // ===========================================================================
  task automatic init_memory();
    for (int b = 0; b < NUM_BLOCKS; b++) begin
      logic [22:0] address;
      bit          unique_address;
      do begin
        address        = 23'($urandom);
        unique_address = 1'b1;
        for (int k = 0; k < b; k++) begin
          if ({blk_bank[k], blk_row[k], blk_col[k]} == address) unique_address = 1'b0;
        end
      end while (!unique_address);
      {blk_bank[b], blk_row[b], blk_col[b]} = address;
      mem[b]                                = secded_ref::encode_burst(secded_ref::random_data());
      blk_busy[b]                           = 1'b0;
      blk_poison[b]                         = '0;
    end
  endtask

  // Drop every expectation; the design drops every request in flight
  task automatic forget_traffic();
    read_exp.delete();
    launch_exp.delete();
    free_exp.delete();
    write_ops.delete();
    for (int r = 0; r < NUM_REQS; r++) begin
      req_queue[r].delete();
      req_holding[r] = 1'b0;
      req_wait[r]    = 0;
    end
    for (int s = 0; s < WB_SLOTS; s++) begin
      slot_busy[s]    = 1'b0;
      slot_written[s] = 1'b0;
    end
    for (int k = 0; k < RMW_SLOTS; k++) begin
      rmw_busy[k] = 1'b0;
      rmw_have[k] = 1'b0;
    end
    // Blocks with a write in flight are undefined; give them new contents
    for (int b = 0; b < NUM_BLOCKS; b++) begin
      if (blk_busy[b]) begin
        mem[b]        = secded_ref::encode_burst(secded_ref::random_data());
        blk_busy[b]   = 1'b0;
        blk_poison[b] = '0;
      end
    end
  endtask

  task automatic drive_idle();
    wr_valid       = '0;
    wr_issue_valid = 1'b0;
    wr_issue_phase = 1'b0;
    wr_issue_tag   = '0;
    rd_issue_valid = 1'b0;
    rd_issue_tag   = '0;
    for (int r = 0; r < NUM_REQS; r++) begin
      wr_slot[r] = wb_slot_t'(r * WB_PORT_SLOTS);
      wr_data[r] = '0;
      wr_strb[r] = '0;
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  typedef enum int {
    STEP_RESET,
    STEP_RUN,
    STEP_DRAIN,
    STEP_READBACK,
    STEP_SETTLE,
    STEP_DONE
  } step_e;

  step_e step;
  int    step_cycles;
  int    ops_done;
  int    readback_next;

  task automatic enter_reset(int cycles);
    rst_n       = 1'b0;
    step        = STEP_RESET;
    step_cycles = cycles;
    forget_traffic();
  endtask

  // Decide the step of this cycle
  task automatic advance();
    step_cycles++;
    case (step)
      STEP_RESET: begin
        step_cycles = step_cycles - 2;
        if (step_cycles <= 0) begin
          int lane_end;
          rst_n = 1'b1;
          n_resets++;
          reads_allowed_at = cyc + RECOVERY_CYCLES + 1;
          if (n_resets > 1) begin
            lane_end = 0;
            for (int l = 0; l < NUM_LANES; l++) begin
              if (lane_last[l] > lane_end) lane_end = lane_last[l];
            end
            garbage_until = cyc + RECOVERY_CYCLES - 40;
            if (lane_end >= cyc + RECOVERY_CYCLES) $fatal(1, "stale lanes outlast the window");
          end
          step        = STEP_RUN;
          step_cycles = 0;
        end
      end
      STEP_RUN: begin
        if (reset_at_op >= 0 && ops_done >= reset_at_op && n_resets == 1) begin
          enter_reset(2 + $urandom_range(4));
        end else if (ops_done >= cfg_ops) begin
          step        = STEP_DRAIN;
          step_cycles = 0;
        end
      end
      STEP_DRAIN: begin
        if (read_exp.size() == 0 && launch_exp.size() == 0 && write_ops.size() == 0
            && free_exp.size() == 0) begin
          step        = STEP_READBACK;
          step_cycles = 0;
        end else if (step_cycles > 2000) begin
          fail("traffic did not drain");
          step = STEP_DONE;
        end
      end
      STEP_READBACK: begin
        if (readback_next >= NUM_BLOCKS) begin
          step        = STEP_SETTLE;
          step_cycles = 0;
        end
      end
      STEP_SETTLE: begin
        if (read_exp.size() == 0 && step_cycles > 10) begin
          step = STEP_DONE;
        end else if (step_cycles > 500) begin
          fail("read-back did not finish");
          step = STEP_DONE;
        end
      end
      default: begin
      end
    endcase
  endtask

  // ===========================================================================
  // Cycle
  // ===========================================================================
  // Outputs are checked and inputs driven at the falling edge; the ready
  // handshake settles within the same half cycle.
  task automatic tick();
    @(negedge clk);
    cyc++;
    if (cyc > WATCHDOG) $fatal(1, "cycle watchdog expired");
    if (rst_n) begin
      check_reads();
      check_writes();
      if (cyc >= garbage_until) check_inflight();
    end
    advance();
    drive_idle();
    drive_lanes();
    if (rst_n) begin
      drive_requesters();
      stimulus(step == STEP_RUN || step == STEP_DRAIN, step == STEP_READBACK);
      #1;
      sample_requesters();
    end
  endtask

  function automatic void report();
    $display("writes %0d (merged %0d, partial words %0d, poisoned words %0d)", n_writes, n_merges,
             n_partial_words, n_poison_written);
    $display("reads %0d (RMW %0d, maintenance %0d), corrected %0d, uncorrectable %0d", n_reads,
             n_rmw_reads, n_maint, n_corrected, n_uncorrectable);
    $display("gate errors %0d, poisoned words read %0d, resets %0d, garbage beats %0d", n_gate,
             n_poison_read, n_resets - 1, n_garbage);

    // The scenario must have exercised what it is named for
    if (n_writes == 0 || n_reads == 0) fail("no traffic");
    if (pct_rmw > 0 && n_merges == 0) fail("no merged write");
    if (pct_err > 0 && cfg_ecc && (n_corrected == 0 || n_uncorrectable == 0)) begin
      fail("no corrected or no uncorrectable word");
    end
    if (test_name == "poison" && (n_poison_written == 0 || n_poison_read == 0)) begin
      fail("no poisoned word written and read back");
    end
    if (pct_gate > 0 && n_gate == 0) fail("no gate error");
    $display("released reads with the last lane before c + RD_LAT %0d, at it %0d", n_before_lat,
             n_at_lat);
    $display("released reads with the last lane at c + RD_LAT + 8 %0d, at c + RD_LAT + 9 %0d",
             n_at_gate, n_past_gate);
    $display("lanes landing while the read before is released from the input %0d", n_restaged);
    if (lat_exact && (n_at_lat == 0 || n_before_lat == 0)) begin
      fail("no read with its last lane exactly at or before c + RD_LAT");
    end
    if (lat_exact && n_restaged == 0) fail("no lane landing as the read before is released");
    if (gate_edge && (n_at_gate == 0 || n_past_gate == 0)) begin
      fail("no read with its last lane exactly at or after the gate deadline");
    end
    if (pct_maint > 0 && n_maint == 0) fail("no maintenance read");
    if (reset_at_op >= 0 && (n_resets != 2 || n_garbage == 0)) fail("reset not exercised");
    $display("in-flight checks %0d", n_inflight_checks);
  endfunction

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
