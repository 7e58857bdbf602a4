// =============================================================================
// test_train_drift_first.svh : first drift rounds after DRIFT_PERIOD is set
// =============================================================================

// =============================================================================
// Round starts seen on the PHY control port
// =============================================================================
// A round begins by writing its 576 probe taps (interface specification,
// Round sequence), so every 576th probe-tap write of a pseudo-channel from
// the first one seen starts a round. Sampled mid-cycle, so the cycle number
// is the cycle on the port.
class train_round_log;
  localparam int ROUND_PROBES = 576;
  cou_env env;
  longint starts[2][$];
  longint probes[2];

  function new(cou_env env);
    this.env = env;
  endfunction

  task run();
    forever begin
      @(negedge env.sys.clk);
      if (env.sys.rst_n !== 1'b1 || env.ctl.valid !== 1'b1) continue;
      if (!(env.ctl.sel inside {PHYCTL_RD_PROBE, PHYCTL_WR_PROBE})) continue;
      begin
        int pc = int'(env.ctl.pc);
        if (probes[pc] % ROUND_PROBES == 0) starts[pc].push_back(env.cycle);
        probes[pc]++;
      end
    end
  endtask

  // Start of round n of a pseudo-channel at or after a cycle, -1 if none
  function longint round_start(int pc, longint from, int n);
    int seen = 0;
    foreach (starts[pc][i]) begin
      if (starts[pc][i] < from) continue;
      if (seen == n) return starts[pc][i];
      seen++;
    end
    return -1;
  endfunction
endclass

// =============================================================================
// train_drift_first
// =============================================================================
// Training with DRIFT_PERIOD 0, a quiet time with the tracker off, then
// DRIFT_PERIOD 2000 with no client traffic. PC0 is first due in the cycle in
// which the tracker is enabled and PC1 half a period after PC0 (interface
// specification, Drift tracking). The write takes effect in some cycle
// between the start of its APB transfer and its completion, so each round
// start must lie between the due cycle counted from those two ends and 200
// cycles after the later one. The first two rounds of each pseudo-channel
// are checked.
task automatic test_train_drift_first(cou_env env);
  localparam longint PERIOD = 2000;
  localparam longint QUIET  = 3000;
  localparam longint SLACK  = 200;
  train_round_log log;
  bit             ok;
  longint         cycles;
  longint         write_start;
  longint         write_end;
  longint         quiet_start;
  test_begin(env, 1000000);
  env.set_progress_timeout(2 * TRAIN_MAX_CYCLES);
  train_random_board(env);
  reg_write(env, cou_ref_model::REG_DRIFT_PERIOD, 32'd0);
  train_run(env, 2 * TRAIN_MAX_CYCLES, ok, cycles);
  if (!ok) return;

  log = new(env);
  fork
    log.run();
  join_none
  quiet_start = env.cycle;
  env.wait_cycles(QUIET);
  if (log.probes[0] + log.probes[1] != 0) begin
    env.error($sformatf("DRIFT_PERIOD 0: expected no probe-tap write in %0d cycles, seen %0d on PC0 and %0d on PC1",
                        QUIET, log.probes[0], log.probes[1]));
  end

  write_start = env.cycle;
  reg_write(env, cou_ref_model::REG_DRIFT_PERIOD, 32'(PERIOD));
  write_end = env.cycle;
  env.wait_cycles(3 * PERIOD / 2 + 2 * SLACK);

  for (int n = 0; n < 2; n++) begin
    for (int pc = 0; pc < 2; pc++) begin
      longint due   = n * PERIOD + pc * (PERIOD / 2);
      longint first = write_start + due;
      longint last  = write_end + due + SLACK;
      longint seen  = log.round_start(pc, write_start, n);
      string  what  = $sformatf("PC%0d round %0d after DRIFT_PERIOD 0 to %0d (APB write over cycles %0d to %0d)",
                                pc, n + 1, PERIOD, write_start, write_end);
      $display("TRAIN_DRIFT_FIRST %s: first probe-tap write at cycle %0d, %0d cycles after the write began, expected %0d to %0d",
               what, seen, seen - write_start, first - write_start, last - write_start);
      if (seen < first || seen > last) begin
        env.error($sformatf("%s: expected the first probe-tap write in cycles %0d to %0d, seen %0d",
                            what, first, last, seen));
      end
    end
  end
  begin
    longint pc0 = log.round_start(0, write_start, 0);
    longint pc1 = log.round_start(1, write_start, 0);
    $display("TRAIN_DRIFT_FIRST PC1's first round starts %0d cycles after PC0's (half a period is %0d)",
             pc1 - pc0, PERIOD / 2);
  end
  test_finish(env);
endtask
