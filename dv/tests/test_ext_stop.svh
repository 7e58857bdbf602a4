// =============================================================================
// test_ext_stop.svh : pseudo-channel progress under QoS and reservations
// =============================================================================

// A pseudo-channel that issues no ACT, PRE or column command for this many
// cycles while a burst to it has been accepted and not answered has
// stopped. Each stretch of the traffic below keeps every port's queue of
// both pseudo-channels stocked, and a row sequence or a forced refresh
// batch takes a few hundred cycles.
localparam longint STOP_GAP_LIMIT = 5000;

// Stretch of traffic with one draw of the valid and ready delays
localparam longint STOP_EPISODE = 50000;

// Drain time after the traffic stops, with the weighted ports idle
localparam longint STOP_DRAIN_LIMIT = 40000;

// =============================================================================
// Traffic over eight 4 KB blocks
// =============================================================================
// Column bursts of every kind of the shared generator, kept inside eight
// 4 KB blocks, with row reads and row writes among them
class stop_traffic extends test_traffic;
  bit [29:0] blocks[8];
  int        row_pct = 20;

  function new(int row_base);
    super.new(0);
    write_pct = 40;
    for (int i = 0; i < 8; i++) begin
      blocks[i] = block_address(1'(i % 2), 2 * ((i / 2) % 2), 0, row_base + i / 4, 0);
    end
  endfunction

  virtual function bit [29:0] base_block();
    return blocks[$urandom_range(7)] + 30'(64 * $urandom_range(63));
  endfunction

  virtual function cou_axi_txn next();
    bit [29:0] base = blocks[$urandom_range(7)];
    if ($urandom_range(99) < row_pct) begin
      if ($urandom_range(1) == 1) return row_write(6'($urandom_range(max_id)), base);
      return row_read(6'($urandom_range(max_id)), base);
    end
    return super.next();
  endfunction
endclass

// =============================================================================
// Progress watch
// =============================================================================
// Bursts in flight with the pseudo-channel of their address, and the last
// cycle with an ACT, PRE or column command on each pseudo-channel
class stop_watch;
  cou_env     env;
  cou_axi_txn inflight[$];
  longint     last_cmd[2];
  longint     longest[2];
  int         stops;

  function new(cou_env env);
    this.env = env;
  endfunction

  function void add(cou_axi_txn t);
    inflight.push_back(t);
  endfunction

  task run();
    forever begin
      @(negedge env.sys.clk);
      for (int pc = 0; pc < 2; pc++) begin
        bit waiting = 1'b0;
        for (int p = 0; p < 2; p++) begin
          if (env.phy[pc].vif.cmd_valid[p] === 1'b1 &&
              env.phy[pc].vif.cmd_kind[p] inside {CMD_ACT, CMD_PRE, CMD_PREA, CMD_RD, CMD_RDA, CMD_WR, CMD_WRA}) begin
            last_cmd[pc] = env.cycle;
          end
        end
        foreach (inflight[i]) begin
          if (inflight[i].addr[12] == 1'(pc) && inflight[i].accept_cycle >= 0 && !inflight[i].done) begin
            waiting = 1'b1;
            break;
          end
        end
        if (!waiting) begin
          last_cmd[pc] = env.cycle;
          continue;
        end
        if (env.cycle - last_cmd[pc] > longest[pc]) longest[pc] = env.cycle - last_cmd[pc];
        if (env.cycle - last_cmd[pc] == STOP_GAP_LIMIT) begin
          stops++;
          env.error($sformatf("PC%0d: no ACT, PRE or column command for %0d cycles from cycle %0d with accepted bursts to it unanswered",
                              pc, STOP_GAP_LIMIT, last_cmd[pc]));
        end
      end
      for (int i = inflight.size() - 1; i >= 0; i--) if (inflight[i].done) inflight.delete(i);
    end
  endtask
endclass

// =============================================================================
// Background head beside rows that wait for its VBA
// =============================================================================
// Weights 8/3/2/0/2 with port 3 in the background, QOS_QUANTUM 255,
// QOS_DEFICIT_CAP 3492 and the reservations 0x906/0x50F/0x000/0x80B/0x309.
// Every port keeps six bursts queued, a fifth of them RD_row or WR_row and
// the rest column bursts of every kind, 40% writes, over eight 4 KB blocks
// on VBAs 0 and 2 of both pseudo-channels, with random valid and ready
// delays on every channel, drawn again every STOP_EPISODE cycles
// (+STOP_EPISODE, +STOP_MAX_GAP and +STOP_MIN_READY change the draw). No
// pseudo-channel may go STOP_GAP_LIMIT cycles without a command while a
// burst to it is unanswered, and once the traffic stops everything must
// drain within STOP_DRAIN_LIMIT cycles. The data of every beat is checked
// by the scoreboard.
task automatic stop_background_run(cou_env env, string label, int age_cap, bit refresh,
                                   longint cycles);
  int          weights[5]  = '{8, 3, 2, 0, 2};
  bit [31:0]   reserves[5] = '{32'h906, 32'h50F, 32'h000, 32'h80B, 32'h309};
  stop_traffic gen         = new(3200);
  stop_watch   watch       = new(env);
  longint      sent[4]     = '{0, 0, 0, 0};
  longint      start;
  longint      episode   = STOP_EPISODE;
  int          max_gap   = 30;
  int          min_ready = 40;
  bit          ok;
  void'($value$plusargs("STOP_CYCLES=%d", cycles));
  void'($value$plusargs("STOP_EPISODE=%d", episode));
  void'($value$plusargs("STOP_MAX_GAP=%d", max_gap));
  void'($value$plusargs("STOP_MIN_READY=%d", min_ready));
  test_begin(env, cycles + STOP_DRAIN_LIMIT + 20000);
  env.set_progress_timeout(cycles + STOP_DRAIN_LIMIT);
  wait_ready(env);

  for (int r = 0; r < 5; r++) begin
    reg_write(env, cou_ref_model::REG_QOS_WEIGHT + 12'(4 * r), weights[r]);
    reg_write(env, cou_ref_model::REG_QOS_RESERVE + 12'(4 * r), reserves[r]);
  end
  reg_write(env, cou_ref_model::REG_QOS_QUANTUM, 32'd255);
  reg_write(env, cou_ref_model::REG_QOS_DEFICIT, 32'd3492);
  reg_write(env, cou_ref_model::REG_QOS_AGE_CAP, age_cap);
  // The device deadline is software's task while refresh_en is 0
  if (!refresh) begin
    row_refresh_enable(env, 1'b0);
    for (int pc = 0; pc < 2; pc++) env.dram[pc].refresh_check = 0;
  end
  for (int i = 0; i < 8; i++) begin
    for (int k = 0; k < 64; k++) void'(ext_preload(env, gen.blocks[i] + 30'(64 * k)));
  end

  // The design's own progress assertion fires first on a stop, so the
  // check of the ports is shown alone with +RTL_ASSERT_OFF
  if ($test$plusargs("RTL_ASSERT_OFF")) $assertoff;

  fork
    watch.run();
  join_none
  start = env.cycle;
  while (env.cycle - start < cycles && watch.stops == 0) begin
    if ((env.cycle - start) % episode == 0) begin
      string knobs = "";
      for (int p = 0; p < 4; p++) begin
        random_knobs(env, p, max_gap, min_ready);
        knobs = {knobs, $sformatf(" port %0d AW/AR/W gaps %0d/%0d/%0d%% W delay %0d RREADY %0d%% BREADY %0d%%;", p,
                                  env.port[p].aw_gap_pct, env.port[p].ar_gap_pct, env.port[p].w_gap_pct,
                                  env.port[p].w_delay, env.port[p].r_ready_pct, env.port[p].b_ready_pct)};
      end
      env.info($sformatf("%s: cycle %0d,%s", label, env.cycle, knobs));
    end
    for (int p = 0; p < 4; p++) begin
      while (env.port[p].busy() < 6) begin
        cou_axi_txn t = gen.next();
        env.port[p].submit(t);
        watch.add(t);
        sent[p]++;
      end
    end
    env.wait_cycles(1);
  end

  ext_wait_idle(env, STOP_DRAIN_LIMIT, ok);
  if (!ok) begin
    env.error($sformatf("%s: bursts still unanswered %0d cycles after the traffic stopped", label,
                        STOP_DRAIN_LIMIT));
  end
  $display("%s: %0d cycles of traffic, bursts sent port0 %0d port1 %0d port2 %0d port3 %0d, longest command gap with bursts waiting PC0 %0d PC1 %0d cycles (limit %0d), %0d stops",
           label, env.cycle - start, sent[0], sent[1], sent[2], sent[3], watch.longest[0],
           watch.longest[1], STOP_GAP_LIMIT, watch.stops);
  if (ok) test_finish(env);
  expect_at_least(env, "bursts sent by background port 3", 1, sent[3]);
endtask

task automatic test_ext_background_stop(cou_env env);
  stop_background_run(env, "BACKGROUND_STOP age cap 1386, refresh on", 1386, 1'b1, 200000);
endtask

task automatic test_ext_background_stop_quiet(cou_env env);
  stop_background_run(env, "BACKGROUND_STOP age cap 0, refresh off", 0, 1'b0, 200000);
endtask

// =============================================================================
// Reservations that fill a queue
// =============================================================================
// QOS_RESERVE holds read entries in [5:0] and write entries in [12:8]
function automatic bit [31:0] stop_reserve(int reads, int writes);
  return (32'(writes) << 8) | 32'(reads);
endfunction

// One 64-byte read, then one 64-byte write, of a port to a pseudo-channel of
// an idle controller. Each must be answered within the 600-cycle read
// target of its valid.
task automatic stop_lone_pair(cou_env env, string label, int port, bit pc, int row);
  bit [29:0]  addr = block_address(pc, $urandom_range(7), $urandom_range(1), row, $urandom_range(31));
  cou_axi_txn rd   = new_read(6'($urandom_range(3)), addr, 0);
  cou_axi_txn wr   = new_write(6'($urandom_range(3)), addr ^ 30'h80, 0);
  bit         ok;
  env.port[port].submit(rd);
  ext_wait_done(env, rd, ROW_READ_BOUND, ok);
  if (!ok) begin
    env.error($sformatf("%s: lone 64-byte read of port %0d to PC%0d (%s) not answered within %0d cycles",
                        label, port, pc, rd.sprint(), ROW_READ_BOUND));
  end
  env.port[port].submit(wr);
  ext_wait_done(env, wr, ROW_READ_BOUND, ok);
  if (!ok) begin
    env.error($sformatf("%s: lone 64-byte write of port %0d to PC%0d (%s) not answered within %0d cycles",
                        label, port, pc, wr.sprint(), ROW_READ_BOUND));
  end
endtask

task automatic stop_reserve_all(cou_env env, bit [31:0] reserves[5]);
  for (int r = 0; r < 5; r++) begin
    reg_write(env, cou_ref_model::REG_QOS_RESERVE + 12'(4 * r), reserves[r]);
  end
endtask

// Every requester is admitted into an idle queue, whatever the others
// reserve. First the reservations 0x000/0x012/0x40D/0x20E/0x113, whose read
// entries add up to the 64 of the read queue with none for port 0, then for
// each port in turn no entries of its own while the other four requesters
// reserve the whole read queue (16 each) and the whole write queue (8
// each), then every requester at the field maximum. In each case a lone
// read and a lone write of the port to each pseudo-channel are answered.
task automatic test_ext_reserve_full_queue(cou_env env);
  localparam int ROW = 3300;
  bit [31:0]     reserves[5];
  int            cases = 0;
  test_begin(env, 200000);
  wait_ready(env);

  reserves = '{32'h000, 32'h012, 32'h40D, 32'h20E, 32'h113};
  stop_reserve_all(env, reserves);
  stop_lone_pair(env, "read entries reserved 0+18+13+14+19", 0, 1'b0, ROW);
  stop_lone_pair(env, "read entries reserved 0+18+13+14+19", 0, 1'b1, ROW);
  cases++;

  for (int p = 0; p < 4; p++) begin
    for (int r = 0; r < 5; r++) reserves[r] = (r == p) ? 32'h0 : stop_reserve(16, 8);
    stop_reserve_all(env, reserves);
    for (int pc = 0; pc < 2; pc++) begin
      stop_lone_pair(env, $sformatf("port %0d with no reservation, the others 16 reads and 8 writes each", p), p,
                     1'(pc), ROW + 1);
    end
    cases++;
  end

  for (int r = 0; r < 5; r++) reserves[r] = stop_reserve(63, 31);
  stop_reserve_all(env, reserves);
  for (int p = 0; p < 4; p++) stop_lone_pair(env, "every reservation at its maximum", p, 1'($urandom_range(1)), ROW + 2);
  cases++;

  test_finish(env);
  $display("RESERVE_FULL_QUEUE %0d reservation settings, each with lone reads and writes", cases);
  expect_eq(env, "bursts answered on port 0", 4 + 4 + 2, env.port[0].responses);
endtask

// QOS_RESERVE 0x410 for every port, an even split of the read queue, and
// none for the maintenance requester. Training must finish within its bound
// of 160,000 cycles.
task automatic test_ext_reserve_full_train(cou_env env);
  bit [31:0] reserves[5] = '{32'h410, 32'h410, 32'h410, 32'h410, 32'h000};
  bit        ok;
  longint    cycles;
  test_begin(env, 2 * TRAIN_MAX_CYCLES + 40000);
  train_random_board(env);
  wait_ready(env);
  stop_reserve_all(env, reserves);
  train_run(env, TRAIN_MAX_CYCLES + TRAIN_POLL_CYCLES, ok, cycles);
  $display("RESERVE_FULL_TRAIN training with ports reserving 16 read entries each and the maintenance requester none: %s after %0d cycles (limit %0d)",
           ok ? "done" : "not done", cycles, TRAIN_MAX_CYCLES);
  if (ok && cycles > TRAIN_MAX_CYCLES + TRAIN_POLL_CYCLES) begin
    env.error($sformatf("training took %0d cycles, more than %0d", cycles, TRAIN_MAX_CYCLES));
  end
endtask
