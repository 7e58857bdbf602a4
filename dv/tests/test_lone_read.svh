// =============================================================================
// test_lone_read.svh : latency of lone 64-byte reads on an idle controller
// =============================================================================

// =============================================================================
// lone_read_latency
// =============================================================================
// After training, with drift tracking stopped and nothing else queued, twenty
// 64-byte reads (ARLEN 0, ARSIZE 6, INCR) are sent one at a time, each once
// the one before has returned and the controller has idled, to blocks
// spread over both pseudo-channels, all VBAs and random rows and columns.
// The wait runs from the AR handshake to the first R beat, and the shortest
// must not exceed LONE_READ_MAX. The scoreboard checks every beat.
//
// Lone read to a closed bank at the reset timings (interface
// specification, DRAM command interface, Read data)
localparam longint LONE_READ_MAX   = 43;
localparam int     LONE_READ_COUNT = 20;

task automatic test_lone_read_latency(cou_env env);
  localparam longint HANG = 2000;
  cou_axi_txn reads[$];
  bit         ok;
  longint     cycles;
  longint     shortest = -1;
  longint     longest = 0;
  longint     sum = 0;
  string      waits = "";
  test_begin(env, 2 * TRAIN_MAX_CYCLES + 200000);
  env.set_progress_timeout(2 * TRAIN_MAX_CYCLES);
  train_random_board(env);
  train_run(env, 2 * TRAIN_MAX_CYCLES, ok, cycles);
  if (!ok) return;
  train_quiesce(env);

  for (int k = 0; k < LONE_READ_COUNT; k++) begin
    bit [29:0]  addr = block_address(1'(k % 2), (k / 2) % 8, 1'($urandom_range(1)), $urandom_range(16382),
                                     $urandom_range(31));
    int         port = (k / 2) % 4;
    cou_axi_txn r;
    void'(ext_preload(env, addr));
    r = new_read(6'($urandom_range(63)), addr, 0);
    env.port[port].submit(r);
    ext_wait_done(env, r, HANG, ok);
    if (!ok) begin
      env.error($sformatf("lone read %0d of 0x%08h on port %0d: no R beat within %0d cycles", k, addr, port,
                          HANG));
      return;
    end
    reads.push_back(r);
    env.wait_cycles(200 + $urandom_range(300));
  end

  foreach (reads[k]) begin
    longint latency = reads[k].done_cycle - reads[k].accept_cycle;
    sum += latency;
    if (shortest < 0 || latency < shortest) shortest = latency;
    if (latency > longest) longest = latency;
    waits = {waits, $sformatf(" %0d", latency)};
  end
  $display("LONE_READ_LATENCY %0d lone 64-byte reads, AR handshake to first R beat:%s cycles",
           reads.size(), waits);
  $display("LONE_READ_LATENCY shortest %0d, longest %0d, mean %.1f cycles, limit on the shortest %0d", shortest,
           longest, real'(sum) / real'(reads.size()), LONE_READ_MAX);
  if (shortest > LONE_READ_MAX) begin
    env.error($sformatf("shortest of %0d lone 64-byte reads: expected at most %0d cycles from the AR handshake to the first R beat, seen %0d",
                        reads.size(), LONE_READ_MAX, shortest));
  end
  test_finish(env);
  expect_eq(env, "R beats checked by the scoreboard", LONE_READ_COUNT, test_sb.beats_checked);
endtask
