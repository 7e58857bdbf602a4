// =============================================================================
// tb_regs.sv : directed testbench of the APB bridge and register file
// =============================================================================

module tb_regs;
  import cou_pkg::*;

  // ===========================================================================
  // Parameters
  // ===========================================================================
  localparam int APB_TIMEOUT = 200;
  localparam int WATCHDOG = 400_000;
  localparam int EVENT_COUNTERS[4] = '{'h174, 'h178, 'h188, 'h18C};

  // ===========================================================================
  // Clocks and resets
  // ===========================================================================
  logic clk;
  logic pclk;
  logic rst_n;
  logic prst_n;
  int   pclk_half;

  int   clk_half;

  initial begin
    clk = 1'b0;
    if (!$value$plusargs("CLK_HALF=%d", clk_half)) clk_half = 2;
    // The half period comes from +CLK_HALF at run time and is never zero
    /* verilator lint_off ZERODLY */
    forever #(clk_half) clk = ~clk;
    /* verilator lint_on ZERODLY */
  end

  initial begin
    pclk = 1'b0;
    if (!$value$plusargs("PCLK_HALF=%d", pclk_half)) pclk_half = 7;
    // The half period comes from +PCLK_HALF at run time and is never zero
    /* verilator lint_off ZERODLY */
    forever #(pclk_half) pclk = ~pclk;
    /* verilator lint_on ZERODLY */
  end

  // ===========================================================================
  // DUT
  // ===========================================================================
  logic                                        psel;
  logic                                        penable;
  logic                                        pwrite;
  logic        [    APB_ADDR_W-1:0]            paddr;
  logic        [    APB_DATA_W-1:0]            pwdata;
  logic        [    APB_DATA_W-1:0]            prdata;
  logic                                        pready;
  logic                                        pslverr;
  logic                                        reg_req;
  logic                                        reg_write;
  logic        [    APB_ADDR_W-1:0]            reg_addr;
  logic        [    APB_DATA_W-1:0]            reg_wdata;
  logic                                        reg_ack;
  logic        [    APB_DATA_W-1:0]            reg_rdata;
  timing_t                                     timing;
  qos_cfg_t                                    qos_cfg;
  partition_t  [     NUM_PORTS-1:0]            partition;
  sched_cfg_t                                  sched_cfg;
  logic                                        ecc_en;
  logic                                        refresh_en;
  logic        [     REF_CAP_W-1:0]            ref_cap;
  logic                                        train_start;
  logic        [DRIFT_PERIOD_W-1:0]            drift_period;
  logic        [DRIFT_BUDGET_W-1:0]            drift_budget;
  logic                                        phyctl_valid;
  logic                                        phyctl_pc;
  phyctl_sel_e                                 phyctl_sel;
  logic        [PHYCTL_INDEX_W-1:0]            phyctl_index;
  logic        [PHYCTL_VALUE_W-1:0]            phyctl_value;
  logic                                        ready;
  logic                                        train_error;
  ecc_event_t  [        NUM_PC-1:0]            ecc_event;
  logic        [        NUM_PC-1:0][      3:0] ecc_corr_inc;
  logic        [        NUM_PC-1:0][      3:0] ecc_uncorr_inc;
  logic        [        NUM_PC-1:0]            gate_error;
  logic        [     NUM_PORTS-1:0]            stat_rd_beat;
  logic        [     NUM_PORTS-1:0]            stat_wr_beat;
  logic        [     NUM_PORTS-1:0]            stat_rd_first;
  logic        [     NUM_PORTS-1:0][LAT_W-1:0] stat_rd_lat;
  logic                                        irq;
  logic        [    APB_DATA_W-1:0]            train_info;
  logic        [        NUM_PC-1:0]            ref_postpone_inc;
  logic        [        NUM_PC-1:0]            ref_forced_inc;
  logic                                        drift_update_inc;
  logic                                        drift_probe_inc;
  logic                                        res_req;
  logic        [               7:0]            res_addr;
  logic        [    APB_DATA_W-1:0]            res_data;

  cou_apb_cdc u_apb_cdc (
      .i_pclk     (pclk),
      .i_prst_n   (prst_n),
      .i_psel     (psel),
      .i_penable  (penable),
      .i_pwrite   (pwrite),
      .i_paddr    (paddr),
      .i_pwdata   (pwdata),
      .o_prdata   (prdata),
      .o_pready   (pready),
      .o_pslverr  (pslverr),
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .o_reg_req  (reg_req),
      .o_reg_write(reg_write),
      .o_reg_addr (reg_addr),
      .o_reg_wdata(reg_wdata),
      .i_reg_ack  (reg_ack),
      .i_reg_rdata(reg_rdata)
  );

  cou_regs u_regs (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_reg_req       (reg_req),
      .i_reg_write     (reg_write),
      .i_reg_addr      (reg_addr),
      .i_reg_wdata     (reg_wdata),
      .o_reg_ack       (reg_ack),
      .o_reg_rdata     (reg_rdata),
      .o_timing        (timing),
      .o_qos_cfg       (qos_cfg),
      .o_partition     (partition),
      .o_sched_cfg     (sched_cfg),
      .o_ecc_en        (ecc_en),
      .o_refresh_en    (refresh_en),
      .o_ref_cap       (ref_cap),
      .o_train_start   (train_start),
      .o_drift_period  (drift_period),
      .o_drift_budget  (drift_budget),
      .o_phyctl_valid  (phyctl_valid),
      .o_phyctl_pc     (phyctl_pc),
      .o_phyctl_sel    (phyctl_sel),
      .o_phyctl_index  (phyctl_index),
      .o_phyctl_value  (phyctl_value),
      .i_ready         (ready),
      .i_init_done     (1'b0),
      .i_train_busy    (1'b0),
      .i_train_error   (train_error),
      .i_train_info    (train_info),
      .i_ecc_event     (ecc_event),
      .i_ecc_corr_inc  (ecc_corr_inc),
      .i_ecc_uncorr_inc(ecc_uncorr_inc),
      .i_gate_error    (gate_error),
      .i_stat_rd_beat  (stat_rd_beat),
      .i_stat_wr_beat  (stat_wr_beat),
      .i_stat_rd_first (stat_rd_first),
      .i_stat_rd_lat   (stat_rd_lat),
      .i_ref_postpone_inc(ref_postpone_inc),
      .i_ref_forced_inc(ref_forced_inc),
      .i_drift_update_inc(drift_update_inc),
      .i_drift_probe_inc(drift_probe_inc),
      .o_res_req       (res_req),
      .o_res_addr      (res_addr),
      .i_res_data      (res_data),
      .o_irq           (irq)
  );

  // Training result table: the word of an address is returned the cycle
  // after its request, as the training engine does
  logic [APB_DATA_W-1:0] result_table[256];
  int                    res_reqs;

  always @(posedge clk) begin
    if (res_req) begin
      res_data <= result_table[res_addr];
      res_reqs++;
    end else begin
      res_data <= 32'hDEAD_BEEF;
    end
  end

  // ===========================================================================
  // Register map of the specification
  // ===========================================================================
  typedef struct {
    int          addr;
    string       name;
    logic [31:0] reset;
    logic [31:0] mask;
  } reg_spec_t;

  reg_spec_t map       [$];
  int        errors;
  int        cycle;
  string     test_name;

  function automatic void add(int addr, string name, logic [31:0] reset, logic [31:0] mask);
    reg_spec_t r;
    r.addr  = addr;
    r.name  = name;
    r.reset = reset;
    r.mask  = mask;
    map.push_back(r);
  endfunction

  // Read-write registers with their writable bits and the reset values of
  // the register map in the interface specification
  function automatic void build_map();
    int timing_reset[22] = '{
        3,
        4,
        2,
        4,
        48,
        15,
        11,
        33,
        15,
        8,
        16,
        299,
        9,
        16,
        8,
        8,
        69,
        69,
        4157,
        14,
        10,
        16
    };
    add('h004, "CTRL", 32'h3, 32'h3);
    add('h010, "IRQ_ENABLE", 0, 32'hF);
    for (int k = 0; k < 22; k++) begin
      add('h040 + 4 * k, $sformatf("TIMING[%0d]", k), timing_reset[k],
          (k == 11 || k == 18) ? 32'hFFFF : (k == 21) ? 32'h3F : 32'hFF);
    end
    for (int r = 0; r < 5; r++) add('h100 + 4 * r, $sformatf("QOS_WEIGHT[%0d]", r), 1, 32'hFF);
    add('h114, "QOS_QUANTUM", 64, 32'hFF);
    add('h118, "QOS_DEFICIT_CAP", 1024, 32'hFFFF);
    add('h11C, "QOS_AGE_CAP", 1024, 32'hFFF);
    for (int r = 0; r < 5; r++) begin
      add('h120 + 4 * r, $sformatf("QOS_RESERVE[%0d]", r), (r == 4) ? 32'h404 : 32'h408, 32'h1F3F);
    end
    for (int p = 0; p < 4; p++)
    add('h140 + 4 * p, $sformatf("PARTITION[%0d]", p), 32'hF003, 32'hFF03);
    add('h160, "WR_WATERMARK", 32'h0818, 32'h3F3F);
    add('h164, "WR_AGE_CAP", 256, 32'hFFF);
    add('h168, "HIT_CAP", 16, 32'h3F);
    add('h16C, "ROW_AGE", 512, 32'hFFF);
    add('h170, "REF_CTRL", 4, 32'hF);
    add('h180, "DRIFT_PERIOD", 2800, 32'hFFFFFF);
    add('h184, "DRIFT_BUDGET", 32, 32'hFFFF);
  endfunction

  function automatic void fail(string msg);
    $error("[%0d] %s", cycle, msg);
    errors++;
  endfunction

  // ===========================================================================
  // APB master
  // ===========================================================================
  task automatic apb(input bit write, input int addr, input logic [31:0] wdata,
                     output logic [31:0] rdata, output bit slverr);
    int waited;
    @(posedge pclk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= APB_ADDR_W'(addr);
    pwdata  <= wdata;
    @(posedge pclk);
    penable <= 1'b1;
    waited = 0;
    do begin
      @(posedge pclk);
      waited++;
      if (waited > APB_TIMEOUT) $fatal(1, "APB transfer to 0x%03x never completed", addr);
    end while (!pready);
    rdata  = prdata;
    slverr = pslverr;
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic wr(int addr, logic [31:0] data);
    logic [31:0] rdata;
    bit          slverr;
    apb(1, addr, data, rdata, slverr);
    if (slverr) fail($sformatf("write 0x%03x got PSLVERR", addr));
  endtask

  task automatic rd(int addr, output logic [31:0] data);
    bit slverr;
    apb(0, addr, 0, data, slverr);
    if (slverr) fail($sformatf("read 0x%03x got PSLVERR", addr));
  endtask

  task automatic expect_rd(int addr, logic [31:0] value, string what);
    logic [31:0] data;
    rd(addr, data);
    if (data !== value)
      fail($sformatf("%s: 0x%03x read 0x%08x, expected 0x%08x", what, addr, data, value));
  endtask

  // PREADY low whenever the APB reset is asserted
  always @(posedge pclk) begin
    if (!prst_n && pready) fail("PREADY high during APB reset");
  end

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) $fatal(1, "cycle watchdog expired");
  end

  // ===========================================================================
  // Stimulus helpers
  // ===========================================================================
  task automatic idle_inputs();
    ready          = 1'b1;
    train_error    = 1'b0;
    ecc_event      = '0;
    ecc_corr_inc   = '0;
    ecc_uncorr_inc = '0;
    gate_error     = '0;
    stat_rd_beat   = '0;
    stat_wr_beat   = '0;
    stat_rd_first  = '0;
    stat_rd_lat    = '0;
    train_info       = '0;
    ref_postpone_inc = '0;
    ref_forced_inc   = '0;
    drift_update_inc = 1'b0;
    drift_probe_inc  = 1'b0;
    for (int k = 0; k < 256; k++) result_table[k] = $urandom();
  endtask

  task automatic core_reset(int cycles);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic check_reset_values(string what);
    expect_rd('h000, 32'h434F_0100, {what, " ID"});
    foreach (map[i]) expect_rd(map[i].addr, map[i].reset, {what, " ", map[i].name});
    expect_rd('h008, 32'h2, {what, " STATUS"});
    expect_rd('h00C, 0, {what, " IRQ_STATUS"});
    expect_rd('h014, 0, {what, " PHY_CTL"});
    for (int a = 'h1C0; a <= 'h1CC; a += 4) expect_rd(a, 0, {what, " ECC log"});
    for (int p = 0; p < 4; p++) begin
      for (int s = 0; s < 5; s++) expect_rd('h200 + 'h20 * p + 4 * s, 0, {what, " port counter"});
    end
    expect_rd('h018, 0, {what, " TRAIN_INFO"});
    foreach (EVENT_COUNTERS[i]) expect_rd(EVENT_COUNTERS[i], 0, {what, " event counter"});
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================
  task automatic test_reset_values();
    int unlisted[13] = '{
        'h01C,
        'h03C,
        'h098,
        'h0FC,
        'h134,
        'h150,
        'h17C,
        'h190,
        'h1D0,
        'h214,
        'h21C,
        'h280,
        'h3FC
    };
    check_reset_values("reset");
    if (timing != TIMING_DEFAULT) fail("o_timing is not TIMING_DEFAULT");

    // Unlisted addresses read 0 and ignore writes without error
    foreach (unlisted[i]) begin
      wr(unlisted[i], 32'hFFFF_FFFF);
      expect_rd(unlisted[i], 0, "unlisted");
    end
    check_reset_values("after unlisted writes");
  endtask

  task automatic test_read_write();
    // Every writable bit, and only those, holds a written value
    foreach (map[i]) begin
      wr(map[i].addr, 32'hFFFF_FFFF);
      expect_rd(map[i].addr, map[i].mask, {map[i].name, " ones"});
      wr(map[i].addr, 32'h5A5A_5A5A);
      expect_rd(map[i].addr, 32'h5A5A_5A5A & map[i].mask, {map[i].name, " pattern"});
    end

    // Outputs carry the fields
    wr('h054, 77);
    if (timing.t_rcdrd != 8'd77) fail("o_timing.t_rcdrd");
    wr('h088, 12345);
    if (timing.t_refipb != 16'd12345) fail("o_timing.t_refipb");
    wr('h108, 9);
    if (qos_cfg.weight[2] != 8'd9) fail("o_qos_cfg.weight[2]");
    wr('h130, 32'h0000_0A1B);
    if (qos_cfg.resv_rd[4] != 6'h1B || qos_cfg.resv_wr[4] != 5'h0A) fail("o_qos_cfg.resv[4]");
    wr('h144, 32'h0000_7201);
    if (partition[1].pc_mask != 2'b01 || partition[1].bank_lo != 4'd2 || partition[1].bank_hi != 4'd7) begin
      fail("o_partition[1]");
    end
    wr('h160, 32'h0000_0520);
    if (sched_cfg.wr_high != 6'h20 || sched_cfg.wr_low != 6'h05) fail("o_sched_cfg watermarks");
    wr('h004, 32'h0000_0002);
    if (ecc_en != 1'b0 || refresh_en != 1'b1) fail("CTRL outputs");
    wr('h180, 32'h00AB_CDEF);
    if (drift_period != 24'hABCDEF) fail("o_drift_period");
  endtask

  // One-cycle pulses of PHY_CTL and CTRL.train_start
  int phyctl_pulses;
  int train_pulses;
  always @(posedge clk) begin
    if (phyctl_valid) phyctl_pulses++;
    if (train_start) train_pulses++;
  end

  task automatic test_pulses();
    phyctl_pulses = 0;
    train_pulses  = 0;
    wr('h014, {8'h00, 8'hA5, 5'h0, 7'h47, 1'b1, 3'd3});
    repeat (4) @(posedge clk);
    if (phyctl_pulses != 1) fail($sformatf("PHY_CTL write gave %0d pulses", phyctl_pulses));
    if (phyctl_sel != PHYCTL_WR_MAIN || phyctl_pc != 1'b1 || phyctl_index != 7'h47
        || phyctl_value != 8'hA5) begin
      fail("PHY_CTL fields");
    end
    expect_rd('h014, 0, "PHY_CTL reads 0");
    wr('h004, 32'h0000_0103);
    repeat (4) @(posedge clk);
    if (train_pulses != 1) fail($sformatf("train_start gave %0d pulses", train_pulses));
    expect_rd('h004, 32'h3, "CTRL.train_start reads 0");
  endtask

  // Interrupt status, enable and write-1-to-clear
  task automatic pulse_events(int corr0, int corr1, int uncorr0, bit gate, bit train);
    @(posedge clk);
    ecc_corr_inc[0]   <= 4'(corr0);
    ecc_corr_inc[1]   <= 4'(corr1);
    ecc_uncorr_inc[0] <= 4'(uncorr0);
    gate_error[1]     <= gate;
    train_error       <= train;
    @(posedge clk);
    ecc_corr_inc   <= '0;
    ecc_uncorr_inc <= '0;
    gate_error     <= '0;
  endtask

  task automatic test_irq();
    logic [31:0] data;
    pulse_events(1, 0, 0, 0, 0);
    expect_rd('h00C, 32'h1, "corrected sets bit 0");
    if (irq) fail("IRQ with nothing enabled");
    wr('h010, 32'h1);
    repeat (2) @(posedge clk);
    if (!irq) fail("IRQ not raised for enabled corrected error");
    pulse_events(0, 0, 2, 1, 1);
    expect_rd('h00C, 32'hF, "all status bits set");
    expect_rd('h008, 32'h1A, "STATUS gate_error and train_error");
    wr('h00C, 32'h1);
    expect_rd('h00C, 32'hE, "W1C bit 0");
    if (irq) fail("IRQ still high after clearing the enabled bit");
    wr('h00C, 32'h0);
    expect_rd('h00C, 32'hE, "writing 0 clears nothing");
    train_error <= 1'b1;
    wr('h00C, 32'hF);
    expect_rd('h00C, 32'h0, "level train_error sets its bit once");
    wr('h010, 32'hF);
    pulse_events(0, 3, 0, 0, 0);
    repeat (2) @(posedge clk);
    if (!irq) fail("IRQ not raised");
    expect_rd('h1C8, 4, "corrected count of all events");
  endtask

  // Error log and counts
  function automatic logic [29:0] log_addr(ecc_event_t e);
    // [29:16] row, [15:13] VBA, [12] PC, [11:7] column, [6] pair member, [5:3] word
    logic [29:0] a;
    a        = '0;
    a[29:16] = e.row;
    a[15]    = e.bank[3];
    a[14:13] = e.bank[1:0];
    a[12]    = e.pc;
    a[11:7]  = e.col;
    a[6]     = e.bank[2];
    a[5:3]   = e.word;
    return a;
  endfunction

  task automatic test_ecc_log();
    ecc_event_t first;
    ecc_event_t second;
    first               = '0;
    first.valid         = 1'b1;
    first.pc            = 1'b1;
    first.bank          = 4'b1110;
    first.row           = 14'h2ABC;
    first.col           = 5'h13;
    first.word          = 3'd5;
    first.syndrome      = 8'h3D;
    first.uncorrectable = 1'b1;
    second              = first;
    second.pc           = 1'b0;
    second.row          = 14'h0001;
    second.syndrome     = 8'h07;

    // Both pseudo-channels in one cycle: PC0 is logged, counts add
    @(posedge clk);
    ecc_event[0]      <= second;
    ecc_event[1]      <= first;
    ecc_corr_inc[0]   <= 4'd5;
    ecc_corr_inc[1]   <= 4'd8;
    ecc_uncorr_inc[0] <= 4'd1;
    ecc_uncorr_inc[1] <= 4'd2;
    @(posedge clk);
    ecc_event      <= '0;
    ecc_corr_inc   <= '0;
    ecc_uncorr_inc <= '0;
    expect_rd('h1C0, 32'(log_addr(second)), "log address of PC0");
    expect_rd('h1C4, {1'b1, 22'h0, 1'b1, 8'h07}, "log info");
    expect_rd('h1C8, 13, "corrected count of both PCs");
    expect_rd('h1CC, 3, "uncorrected count of both PCs");

    // A later error does not replace the first
    @(posedge clk);
    ecc_event[1] <= first;
    @(posedge clk);
    ecc_event <= '0;
    expect_rd('h1C0, 32'(log_addr(second)), "first error kept");

    // Clear, then the next error is logged
    wr('h1C4, 32'h8000_0000);
    expect_rd('h1C4, 0, "log cleared");
    @(posedge clk);
    ecc_event[1] <= first;
    @(posedge clk);
    ecc_event <= '0;
    expect_rd('h1C0, 32'(log_addr(first)), "log address after clear");
    expect_rd('h1C4, {1'b1, 22'h0, 1'b1, 8'h3D}, "log info after clear");
    wr('h1C8, 0);
    expect_rd('h1C8, 0, "corrected count cleared");
  endtask

  // Port counters
  task automatic test_counters();
    int beats  [4];
    int lat_sum[4];
    int lat_max[4];
    int bursts [4];
    foreach (beats[p]) begin
      beats[p]   = 0;
      lat_sum[p] = 0;
      lat_max[p] = 0;
      bursts[p]  = 0;
    end
    for (int i = 0; i < 500; i++) begin
      @(posedge clk);
      for (int p = 0; p < 4; p++) begin
        bit beat;
        bit first;
        int lat;
        beat  = $urandom_range(1);
        first = beat && ($urandom_range(3) == 0);
        lat   = $urandom_range(2000);
        stat_rd_beat[p]  <= beat;
        stat_wr_beat[p]  <= !beat;
        stat_rd_first[p] <= first;
        stat_rd_lat[p]   <= LAT_W'(lat);
        beats[p] += beat;
        if (first) begin
          bursts[p]++;
          lat_sum[p] += lat;
          if (lat > lat_max[p]) lat_max[p] = lat;
        end
      end
    end
    @(posedge clk);
    stat_rd_beat  <= '0;
    stat_wr_beat  <= '0;
    stat_rd_first <= '0;
    for (int p = 0; p < 4; p++) begin
      expect_rd('h200 + 'h20 * p, beats[p], "RD_BEATS");
      expect_rd('h204 + 'h20 * p, 500 - beats[p], "WR_BEATS");
      expect_rd('h208 + 'h20 * p, bursts[p], "RD_BURSTS");
      expect_rd('h20C + 'h20 * p, lat_sum[p], "RD_LAT_SUM");
      expect_rd('h210 + 'h20 * p, lat_max[p], "RD_LAT_MAX");
    end
    wr('h20C + 'h20 * 2, 32'h1234);
    expect_rd('h20C + 'h20 * 2, 0, "RD_LAT_SUM cleared by any write");
    expect_rd('h200 + 'h20 * 2, beats[2], "other counters kept");

    // Saturation of the latency sum: 65538 bursts of latency 65535
    @(posedge clk);
    stat_rd_first[3] <= 1'b1;
    stat_rd_lat[3]   <= '1;
    repeat (65538) @(posedge clk);
    stat_rd_first[3] <= 1'b0;
    @(posedge clk);
    expect_rd('h20C + 'h20 * 3, 32'hFFFF_FFFF, "RD_LAT_SUM saturates");
    expect_rd('h210 + 'h20 * 3, 32'h0000_FFFF, "RD_LAT_MAX");
  endtask

  `include "tb_regs_bridge.svh"

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "reset_values";
    errors  = 0;
    cycle   = 0;
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    rst_n   = 1'b0;
    prst_n  = 1'b0;
    idle_inputs();
    build_map();
    repeat (5) @(posedge pclk);
    rst_n  <= 1'b1;
    prst_n <= 1'b1;

    unique case (test_name)
      "reset_values": test_reset_values();
      "read_write":   test_read_write();
      "pulses":       test_pulses();
      "irq":          test_irq();
      "ecc_log":      test_ecc_log();
      "counters":     test_counters();
      "core_reset":   test_core_reset();
      "apb_reset":    test_apb_reset();
      "event_counters": test_event_counters();
      "train_window": test_train_window();
      "bridge":       test_bridge(600);
      "apb_reset_payload": test_apb_reset_payload();
      "core_reset_ack": test_core_reset_ack();
      default:        $fatal(1, "unknown test %s", test_name);
    endcase

    if (errors == 0) begin
      $display("TEST PASSED: %s", test_name);
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %s, %0d errors", test_name, errors);
    end
  end

endmodule
