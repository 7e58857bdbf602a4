// =============================================================================
// tb_regs_bridge.svh : event counter, training window, bridge and reset tests
// =============================================================================

// Refresh and drift event counters: both pseudo-channels add, a write
// clears, and an event in the cycle of the clear is counted after it
task automatic stop_events();
  ref_postpone_inc <= '0;
  ref_forced_inc   <= '0;
  drift_update_inc <= 1'b0;
  drift_probe_inc  <= 1'b0;
endtask

task automatic test_event_counters();
  int expect_count[4];
  foreach (expect_count[i]) expect_count[i] = 0;
  for (int i = 0; i < 400; i++) begin
    @(posedge clk);
    ref_postpone_inc <= NUM_PC'($urandom_range(3));
    ref_forced_inc   <= NUM_PC'($urandom_range(3));
    drift_update_inc <= 1'($urandom_range(1));
    drift_probe_inc  <= 1'($urandom_range(1));
  end
  @(posedge clk);
  stop_events();
  repeat (2) @(posedge clk);
  begin
    int count_model[4];
    foreach (count_model[i]) count_model[i] = event_count[i];
    for (int i = 0; i < 4; i++) begin
      expect_rd(EVENT_COUNTERS[i], count_model[i], $sformatf("event counter %0d", i));
    end
  end

  // Clear while events keep arriving: the read after the clear sees only
  // the events counted since it
  for (int i = 0; i < 4; i++) begin
    logic [31:0] data;
    fork
      begin
        counting = 1;
        wr(EVENT_COUNTERS[i], 32'hFFFF_FFFF);
        counting = 0;
      end
      begin
        while (counting) begin
          @(posedge clk);
          ref_postpone_inc <= 2'b11;
          ref_forced_inc   <= 2'b11;
          drift_update_inc <= 1'b1;
          drift_probe_inc  <= 1'b1;
        end
        @(posedge clk);
        stop_events();
      end
    join
    repeat (3) @(posedge clk);
    rd(EVENT_COUNTERS[i], data);
    if (data == 0 || data != 32'(clear_window(i))) begin
      fail($sformatf("counter %0d read %0d after a clear under events, expected %0d", i, data,
                     clear_window(i)));
    end
  end
endtask

// Events seen by the register file, counted here from its inputs. The
// register file registers each request and acts on it a cycle later.
int event_count[4];
bit counting;
int since_clear[4];
bit clear_taken[4];
always @(posedge clk) begin
  int add[4];
  add[0] = int'(ref_postpone_inc[0]) + int'(ref_postpone_inc[1]);
  add[1] = int'(ref_forced_inc[0]) + int'(ref_forced_inc[1]);
  add[2] = int'(drift_update_inc);
  add[3] = int'(drift_probe_inc);
  for (int i = 0; i < 4; i++) begin
    event_count[i] += add[i];
    since_clear[i] += add[i];
    if (clear_taken[i]) since_clear[i] = add[i];
    clear_taken[i] = rst_n && reg_req && reg_write && (int'(reg_addr) == EVENT_COUNTERS[i]);
  end
end

function automatic int clear_window(int i);
  return since_clear[i];
endfunction

// TRAIN_INFO follows its input; TRAIN_RESULT[k] reads word k of the table
task automatic test_train_window();
  int reqs_before;
  train_info = 32'hA5C3_0F18;
  expect_rd('h018, 32'hA5C3_0F18, "TRAIN_INFO");
  for (int i = 0; i < 64; i++) begin
    int k;
    k = (i < 4) ? ((i == 0) ? 0 : (i == 1) ? 255 : i) : $urandom_range(255);
    reqs_before = res_reqs;
    expect_rd('h400 + 4 * k, result_table[k], $sformatf("TRAIN_RESULT[%0d]", k));
    if (res_reqs != reqs_before + 1) fail("TRAIN_RESULT read did not make one request");
  end
  reqs_before = res_reqs;
  wr('h400 + 4 * 7, 32'h1234_5678);
  expect_rd('h000, 32'h434F_0100, "ID after a result read");
  if (res_reqs != reqs_before) fail("write or other read made a result request");
  expect_rd('h41C, result_table[7], "TRAIN_RESULT is read only");
endtask

// Bridge under resets of either domain at any ratio of the clocks. Every
// completed transfer is checked against a model of the registers: a read
// returns a value the register can hold, an OKAY write takes effect, and a
// PSLVERR transfer has none. A stale acknowledge shows up as a read of the
// wrong value or a write that did not land.
localparam int BRIDGE_REGS = 5;
localparam int BRIDGE_ADDR[BRIDGE_REGS] = '{'h118, 'h180, 'h184, 'h088, 'h06C};
localparam logic [31:0] BRIDGE_RESET[BRIDGE_REGS] = '{1024, 2800, 32, 4157, 299};
localparam logic [31:0] BRIDGE_MASK[BRIDGE_REGS] = '{'hFFFF, 'hFFFFFF, 'hFFFF, 'hFFFF, 'hFFFF};

task automatic test_bridge(int rounds);
  // Values each register may hold: more than one after an abandoned write
  logic [31:0] maybe    [BRIDGE_REGS][$];
  int          okay;
  int          refused;
  int          abandoned;
  bit          after_reset;
  after_reset = 0;
  okay        = 0;
  refused     = 0;
  abandoned   = 0;
  for (int k = 0; k < BRIDGE_REGS; k++) maybe[k] = '{BRIDGE_RESET[k]};

  for (int i = 0; i < rounds; i++) begin
    int          r;
    bit          write;
    logic [31:0] wdata;
    logic [31:0] data;
    bit          slverr;
    bit          done;
    int          fault;
    int          delay;
    r      = $urandom_range(BRIDGE_REGS - 1);
    write  = $urandom_range(1);
    wdata  = $urandom() & BRIDGE_MASK[r];
    fault  = $urandom_range(9);
    delay  = $urandom_range(24);
    done   = 0;
    slverr = 0;
    data   = '0;

    fork
      begin : xfer
        apb(write, BRIDGE_ADDR[r], wdata, data, slverr);
        done = 1;
      end
      begin
        if (fault == 0) begin
          // APB reset in the transfer
          repeat (delay) @(posedge pclk);
          if (!done) begin
            prst_n <= 1'b0;
            disable xfer;
            psel    <= 1'b0;
            penable <= 1'b0;
            repeat (1 + $urandom_range(2)) @(posedge pclk);
            prst_n <= 1'b1;
          end
        end else if (fault == 1) begin
          // Core reset in the transfer
          repeat (delay) @(posedge clk);
          rst_n <= 1'b0;
          repeat (1 + $urandom_range(6)) @(posedge clk);
          rst_n <= 1'b1;
        end
      end
    join

    if (fault == 1) begin
      // Every register is back at reset, except that a write made after
      // the reset leaves its value
      for (int k = 0; k < BRIDGE_REGS; k++) maybe[k] = '{BRIDGE_RESET[k]};
      if (write && !slverr) maybe[r].push_back(wdata);
      if (slverr && data != 0) fail("refused transfer returned data");
      if (slverr) refused++;
      else okay++;
    end else if (!done) begin
      abandoned++;
      if (write) maybe[r].push_back(wdata);
    end else if (slverr && after_reset) begin
      // The bridge may still be seeing the core reset of the last round
      refused++;
      if (data != 0) fail("refused transfer returned data");
    end else if (slverr) begin
      fail($sformatf("transfer %0d to 0x%03x refused with no core reset", i, BRIDGE_ADDR[r]));
    end else begin
      okay++;
      if (write) begin
        maybe[r] = '{wdata};
      end else if (data inside {maybe[r]}) begin
        maybe[r] = '{data};
      end else begin
        fail($sformatf("read %0d of 0x%03x returned 0x%08x, which it cannot hold (%0d candidates, first 0x%08x)",
                       i, BRIDGE_ADDR[r], data, maybe[r].size(), maybe[r][0]));
      end
    end
    after_reset = (fault == 1) || (after_reset && slverr);
  end

  // Final check of every register, once the bridge answers again
  for (int k = 0; k < BRIDGE_REGS; k++) begin
    logic [31:0] data;
    bit          slverr;
    int          tries;
    tries = 0;
    do begin
      apb(0, BRIDGE_ADDR[k], 0, data, slverr);
      tries++;
    end while (slverr && after_reset && tries < 4);
    if (slverr) fail($sformatf("final read of 0x%03x refused", BRIDGE_ADDR[k]));
    else if (!(data inside {maybe[k]})) begin
      fail($sformatf("final 0x%03x read 0x%08x, which it cannot hold", BRIDGE_ADDR[k], data));
    end
    after_reset = 0;
  end
  $display("  bridge: %0d transfers completed, %0d refused around a core reset, %0d abandoned by an APB reset",
           okay, refused, abandoned);
  if (abandoned == 0 || refused == 0) fail("no transfer met a reset of each domain");
endtask

// Core reset alone: PSLVERR during it, defaults after it, first access works
task automatic test_core_reset();
  logic [31:0] data;
  bit          slverr;
  int          errored;
  int          attempts;
  int          undone;
  wr('h114, 32);
  expect_rd('h114, 32, "quantum written");
  @(posedge clk);
  rst_n <= 1'b0;
  repeat (20) @(posedge clk);
  apb(1, 'h114, 99, data, slverr);
  if (!slverr) fail("write during core reset without PSLVERR");
  apb(0, 'h114, 0, data, slverr);
  if (!slverr || data != 0) fail("read during core reset not PSLVERR with zero data");
  apb(0, 'h000, 0, data, slverr);
  if (!slverr || data != 0) fail("ID read during core reset not PSLVERR with zero data");
  @(posedge clk);
  rst_n <= 1'b1;

  // Accesses from the first cycle after the reset may still see it for a
  // few cycles and answer PSLVERR with zero data, then complete normally.
  attempts = 0;
  do begin
    apb(0, 'h114, 0, data, slverr);
    attempts++;
    if (slverr && data != 0) fail("PSLVERR read after core reset returned data");
    if (attempts > 4) fail("bridge still reports the core reset");
  end while (slverr && attempts <= 4);
  if (data != 64) fail("quantum not back to default after core reset");
  check_reset_values("after core reset");

  // Reset in mid-transfer: PSLVERR and no effect, or carried out. A write
  // the core made before the reset began is then undone by the reset.
  errored = 0;
  undone  = 0;
  for (int i = 0; i < 40; i++) begin
    fork
      apb(1, 'h118, 32'(100 + i), data, slverr);
      begin
        repeat (i) @(posedge clk);
        core_reset(1 + (i % 7) * 5);
      end
    join
    repeat (40) @(posedge clk);
    rd('h118, data);
    if (slverr) errored++;
    else if (data == 1024) undone++;
    if (slverr && data != 1024) fail($sformatf("write %0d with PSLVERR took effect", i));
    if (!slverr && data != 1024 && data != 32'(100 + i)) fail($sformatf("write %0d lost", i));
    wr('h118, 1024);
  end
  $display(
      "  transfers across a core reset: %0d PSLVERR, %0d done then undone by the reset, %0d carried out",
      errored, undone, 40 - errored - undone);
  if (errored == 0) fail("no transfer was caught by a core reset");
endtask

// APB reset alone: transfer abandoned, configuration kept, next one works
task automatic test_apb_reset();
  logic [31:0] data;
  bit          slverr;
  repeat (20) @(posedge pclk);
  wr('h11C, 300);
  wr('h100, 7);
  for (int i = 0; i < 30; i++) begin
    fork
      begin : xfer
        apb(0, 'h100, 0, data, slverr);
      end
      begin
        repeat (1 + i) @(posedge pclk);
        prst_n <= 1'b0;
        disable xfer;
        psel    <= 1'b0;
        penable <= 1'b0;
        repeat (1 + i % 3) @(posedge pclk);
        prst_n <= 1'b1;
      end
    join
    expect_rd('h11C, 300, $sformatf("first read after APB reset %0d", i));
    expect_rd('h100, 7, "weight kept across APB reset");
    if (qos_cfg.age_cap != 12'd300) fail("configuration output changed by APB reset");
  end

  // Abandoned writes: the value is either old or new, and the bridge recovers
  for (int i = 0; i < 20; i++) begin
    fork
      begin : xfer_w
        apb(1, 'h184, 32'(500 + i), data, slverr);
      end
      begin
        repeat (2 + i) @(posedge pclk);
        prst_n <= 1'b0;
        disable xfer_w;
        psel    <= 1'b0;
        penable <= 1'b0;
        @(posedge pclk);
        prst_n <= 1'b1;
      end
    join
    rd('h184, data);
    if (data != 32'(500 + i) && data != 32'(500 + i - 1) && !(i == 0 && data == 32)) begin
      fail($sformatf("abandoned write left 0x%08x", data));
    end
    wr('h184, 32'(500 + i));
  end
endtask

// Transfer presented on APB, for the checks of what the core makes of it
bit          presented_valid;
bit          presented_write;
int          presented_addr;
logic [31:0] presented_wdata;
int          core_accesses;
time         capture_time;

// The core acts on exactly the transfer presented, never on a mix of it and
// other fields
always @(posedge clk) begin
  if (rst_n && reg_req) begin
    capture_time = $time;
    if (presented_valid) begin
      core_accesses++;
      if (reg_write !== presented_write || int'(reg_addr) != presented_addr
          || (presented_write && reg_wdata !== presented_wdata)) begin
        fail($sformatf("core made %s of 0x%03x (0x%08x), presented %s of 0x%03x (0x%08x)",
                       reg_write ? "a write" : "a read", reg_addr, reg_wdata,
                       presented_write ? "a write" : "a read", presented_addr, presented_wdata));
      end
    end
  end
end

// The fields seen by the core hold while it can act on its synchronized
// request (core states idle and access)
logic        fields_seen_valid;
logic [APB_ADDR_W+APB_DATA_W:0] fields_seen;
always @(posedge clk) begin
  if (rst_n && u_apb_cdc.req_sync && (int'(u_apb_cdc.core_state_r) inside {1, 2})) begin
    if (fields_seen_valid && fields_seen !== {reg_write, reg_addr, reg_wdata}) begin
      fail($sformatf("fields changed from %h to %h while the core sees the request", fields_seen,
                     {reg_write, reg_addr, reg_wdata}));
    end
    fields_seen_valid = 1'b1;
    fields_seen       = {reg_write, reg_addr, reg_wdata};
  end else begin
    fields_seen_valid = 1'b0;
  end
end

// APB reset beside the core's capture: writes of PARTITION[1] cut off by an
// APB reset at every pclk edge from the setup phase on, the clocks drifting
// against each other between rounds. The write is made as presented or not
// at all, and no other register changes.
task automatic test_apb_reset_payload();
  logic [31:0] data;
  logic [31:0] expect_value;
  int          made;
  int          dropped;
  int          beside;
  bit          slverr;
  expect_value = 32'hF003;
  made         = 0;
  dropped      = 0;
  beside       = 0;
  for (int i = 0; i < 240; i++) begin
    int          accesses_before;
    time         reset_time;
    logic [31:0] wdata;
    wdata = (i % 2 == 0) ? 32'h0000_7001 : (32'($urandom) & 32'hFF03);
    repeat ($urandom_range(3)) @(posedge clk);
    #($urandom_range(2 * clk_half - 1));
    presented_valid = 1'b1;
    presented_write = 1'b1;
    presented_addr  = 'h144;
    presented_wdata = wdata;
    accesses_before = core_accesses;
    capture_time    = 0;
    fork
      begin : xfer
        apb(1, 'h144, wdata, data, slverr);
      end
      begin
        repeat (1 + i % 8) @(posedge pclk);
        prst_n <= 1'b0;
        reset_time = $time;
        disable xfer;
        psel    <= 1'b0;
        penable <= 1'b0;
        repeat (1 + $urandom_range(2)) @(posedge pclk);
        prst_n <= 1'b1;
      end
    join
    // Past the request synchronizer, then compare
    repeat (4) @(posedge clk);
    presented_valid = 1'b0;
    if (core_accesses > accesses_before) begin
      made++;
      expect_value = wdata;
      if (capture_time >= reset_time && capture_time - reset_time <= 2 * clk_half) beside++;
    end else begin
      dropped++;
    end
    rd('h144, data);
    if (data !== expect_value) begin
      fail($sformatf("PARTITION[1] reads 0x%08x after round %0d, expected 0x%08x", data, i,
                     expect_value));
    end
  end
  expect_rd('h004, 32'h3, "CTRL after APB resets");
  expect_rd('h040, 32'd3, "T_RRDS after APB resets");
  expect_rd('h140, 32'hF003, "PARTITION[0] after APB resets");
  $display("  APB resets beside the capture: %0d writes made, %0d dropped, %0d made within a core cycle after the reset",
           made, dropped, beside);
  if (made == 0 || dropped == 0 || beside == 0) fail("the resets missed the core's capture window");
endtask

// Core reset while the acknowledge is on its way to the APB side, at every
// core cycle from the setup phase on. A transfer that the core side had not
// finished (acknowledge not yet withdrawn) completes only after the reset has
// ended, with PSLVERR and no effect or with OKAY and its effect. One that it
// had finished may complete in the reset, with OKAY.
time core_reset_start;
time core_reset_end;
bit  core_reset_watch;
bit  core_finished;
always @(posedge pclk) begin
  if (core_reset_watch && pready && !core_finished && core_reset_start != 0
      && core_reset_end == 0) begin
    fail($sformatf("PREADY high %0d time units into a core reset", $time - core_reset_start));
  end
end

task automatic test_core_reset_ack();
  int          in_flight;
  int          acked;
  int          refused;
  int          kept;
  in_flight = 0;
  acked     = 0;
  refused   = 0;
  kept      = 0;
  for (int i = 0; i < 160; i++) begin
    logic [31:0] data;
    logic [31:0] wdata;
    bit          slverr;
    bit          write;
    bit          done;
    bit          ack_up;
    int          tries;
    write            = (i % 2 == 1);
    wdata            = 32'(100 + i) & 32'hFF;
    done             = 0;
    ack_up           = 0;
    core_reset_start = 0;
    core_reset_end   = 0;
    core_finished    = 0;
    core_reset_watch = 1;
    repeat ($urandom_range(2)) @(posedge clk);
    fork
      begin
        apb(write, write ? 'h114 : 'h000, wdata, data, slverr);
        done = 1;
      end
      begin
        @(posedge pclk iff psel);
        repeat ((i / 2) % 40) @(posedge clk);
        if (!done) begin
          rst_n <= 1'b0;
          @(posedge clk);
          core_reset_start = $time;
          ack_up = u_apb_cdc.ack_r;
          // Handshake over in the core domain, response taken on APB
          core_finished = !u_apb_cdc.ack_r && !u_apb_cdc.req_r
                       && (int'(u_apb_cdc.apb_state_r) >= 4);
          repeat (39) @(posedge clk);
          rst_n <= 1'b1;
          @(posedge clk);
          core_reset_end = $time;
        end
      end
    join
    core_reset_watch = 0;
    if (core_reset_start == 0) continue;
    in_flight++;
    if (ack_up) acked++;
    if (slverr) refused++;
    if (core_finished && slverr) fail($sformatf("transfer %0d finished by the core got PSLVERR", i));

    // Response the specification allows
    if (!write) begin
      if (slverr && data !== 0) fail($sformatf("refused ID read %0d returned 0x%08x", i, data));
      if (!slverr && data !== 32'h434F_0100)
        fail($sformatf("ID read %0d across a core reset returned 0x%08x with OKAY", i, data));
    end else begin
      repeat (10) @(posedge clk);
      tries = 0;
      do begin
        logic [31:0] value;
        bit          value_err;
        apb(0, 'h114, 0, value, value_err);
        tries++;
        data = value;
        if (!value_err) break;
      end while (tries < 6);
      if (slverr && data != 64) fail($sformatf("refused write %0d took effect (0x%08x)", i, data));
      if (!slverr && data != 64 && data != wdata) fail($sformatf("write %0d left 0x%08x", i, data));
      if (!slverr && data == wdata) kept++;
      wr('h114, 64);
    end
  end
  $display("  core resets with a transfer in flight: %0d, acknowledge already up %0d, PSLVERR %0d, writes kept %0d",
           in_flight, acked, refused, kept);
  if (acked == 0 || refused == 0 || in_flight == refused) begin
    fail("no reset met both an acknowledge in flight and a refused transfer");
  end
endtask
