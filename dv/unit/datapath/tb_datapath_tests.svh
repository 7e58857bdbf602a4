// =============================================================================
// tb_datapath_tests.svh : test settings, codec test and scenario report
// =============================================================================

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
  // Scenario report
  // ===========================================================================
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
