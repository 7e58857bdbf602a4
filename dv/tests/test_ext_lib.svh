// =============================================================================
// test_ext_lib.svh : helpers of the scheduling and ordering tests
// =============================================================================

// Quiet time after a core reset alone, in cycles (interface specification, Resets)
localparam int EXT_QUIET_CYCLES = 320;

// =============================================================================
// Backdoor contents
// =============================================================================
// Random contents in the device and the model, so reads do not all return zero
function automatic bit [511:0] ext_preload(cou_env env, bit [29:0] addr);
  cou_ref_value v    = new();
  bit           pc   = cou_ref_model::addr_pc(addr);
  bit [3:0]     bank = cou_ref_model::addr_bank(addr);
  bit [13:0]    row  = cou_ref_model::addr_row(addr);
  bit [4:0]     col  = cou_ref_model::addr_col(addr);
  v.data    = random_data();
  v.unknown = '0;
  v.error   = '0;
  if (!test_sb.set_value(addr, v)) begin
    env.error($sformatf("preload of 0x%08h while the block is in flight", addr));
  end
  env.dram[pc].poke_data(bank, row, col, v.data);
  return v.data;
endfunction

// Every block of one 4 KB block of a VBA
function automatic void ext_preload_row(cou_env env, bit pc, int vba, int row);
  for (int i = 0; i < 64; i++) begin
    void'(ext_preload(env, block_address(pc, vba, i % 2, row, i / 2)));
  end
endfunction

// Value a quiet block must hold, from the model
function automatic bit ext_expected(cou_env env, bit [29:0] addr, output bit [511:0] data);
  cou_ref_value v;
  if (!test_sb.expected_block(addr, v)) return 1'b0;
  if (v.unknown != '0) return 1'b0;
  data = v.data;
  return 1'b1;
endfunction

// =============================================================================
// Waits with a limit
// =============================================================================
task automatic ext_wait_done(cou_env env, cou_axi_txn t, longint limit, output bit ok);
  longint start = env.cycle;
  while (!t.done && env.cycle - start < limit) env.wait_cycles(1);
  ok = t.done;
endtask

task automatic ext_wait_idle(cou_env env, longint limit, output bit ok);
  longint start = env.cycle;
  int     busy;
  do begin
    busy = 0;
    for (int p = 0; p < 4; p++) busy += env.port[p].busy();
    if (busy != 0) env.wait_cycles(1);
  end while (busy != 0 && env.cycle - start < limit);
  ok = (busy == 0);
endtask

// =============================================================================
// Read streams that keep one port saturated
// =============================================================================
class ext_stream;
  int        port;
  int        depth      = 40;
  int        len        = 7;
  bit        row        = 0;
  int        row_base   = 100;
  int        rows       = 2;
  bit        pc_only    = 0;
  bit        pc_value   = 0;
  int        write_pct  = 0;
  bit        stop;
  longint    submitted;
  longint    beats;
  bit [5:0]  next_id;
  int        ids        = 8;

  // Bursts in flight, for the pseudo-channel balance and the latency figures
  cou_axi_txn inflight[$];
  longint     pending[2];
  longint     latency_sum;
  longint     latency_count;

  function new(int port);
    this.port = port;
  endfunction

  // Both pseudo-channels are kept stocked, because AR order would otherwise
  // let a full return-buffer bank starve the other pseudo-channel of requests.
  function bit pick_pc();
    if (pc_only) return pc_value;
    if (pending[0] != pending[1]) return (pending[1] < pending[0]);
    return 1'($urandom_range(1));
  endfunction

  function void retire();
    for (int i = inflight.size() - 1; i >= 0; i--) begin
      cou_axi_txn t = inflight[i];
      if (!t.done) continue;
      pending[t.addr[12]] -= t.num_beats();
      if (!t.write && !t.abandoned) begin
        latency_sum += t.done_cycle - t.accept_cycle;
        latency_count++;
      end
      inflight.delete(i);
    end
  endfunction

  function longint mean_latency();
    return (latency_count == 0) ? 0 : latency_sum / latency_count;
  endfunction

  // Burst start: 8 blocks alternating the two banks of a VBA, or a whole row
  function bit [29:0] start_addr();
    bit pc  = pick_pc();
    int vba = $urandom_range(7);
    int r   = row_base + $urandom_range(rows - 1);
    if (row) return block_address(pc, vba, 0, r, 0);
    return block_address(pc, vba, 0, r, 4 * $urandom_range(7));
  endfunction

  function void preload(cou_env env);
    for (int pc = 0; pc < 2; pc++) begin
      if (pc_only && pc != pc_value) continue;
      for (int vba = 0; vba < 8; vba++) begin
        for (int r = 0; r < rows; r++) ext_preload_row(env, 1'(pc), vba, row_base + r);
      end
    end
  endfunction

  function cou_axi_txn next();
    cou_axi_txn t;
    bit [5:0]   id = next_id;
    next_id = 6'((next_id + 1) % ids);
    if (write_pct > 0 && $urandom_range(99) < write_pct) begin
      t = new_write(id + 6'd32, start_addr(), row ? 63 : len, 6, 2'b01, row);
    end else begin
      t = new_read(id, start_addr(), row ? 63 : len, 6, 2'b01, row);
      beats += t.num_beats();
    end
    submitted++;
    inflight.push_back(t);
    pending[t.addr[12]] += t.num_beats();
    return t;
  endfunction

  task run(cou_env env);
    stop = 0;
    while (!stop) begin
      retire();
      while (env.port[port].busy() < depth) env.port[port].submit(next());
      env.wait_cycles(1);
    end
  endtask
endclass

// =============================================================================
// R beats per port over a window
// =============================================================================
task automatic ext_window(cou_env env, longint cycles, output longint beats[4]);
  longint start[4];
  for (int p = 0; p < 4; p++) start[p] = env.port[p].r_beats;
  env.wait_cycles(cycles);
  for (int p = 0; p < 4; p++) beats[p] = env.port[p].r_beats - start[p];
endtask

// =============================================================================
// PHY command log, sampled mid-cycle so the cycle number is the bus cycle
// =============================================================================
class ext_cmd;
  longint cycle;
  int     pc;
  int     phase;
  cmd_e   kind;
  int     bank;
  int     row;
  int     col;
endclass

class ext_cmd_log;
  cou_env                env;
  virtual cou_phy_bus_if vif[2];
  ext_cmd                cmds[$];
  bit                    record = 1;

  // Reset release and the first command after it, per pseudo-channel
  longint                release_cycle = -1;
  ext_cmd                first_after[2];
  ext_cmd                early[$];
  bit                    prev_rst_n = 1'b1;

  function new(cou_env env);
    this.env = env;
    vif[0]   = env.phy[0].vif;
    vif[1]   = env.phy[1].vif;
  endfunction

  task run();
    forever begin
      @(negedge vif[0].clk);
      sample(env.cycle, env.sys.rst_n);
    end
  endtask

  function void sample(longint cycle, logic rst_n);
    if (rst_n === 1'b1 && prev_rst_n !== 1'b1 && env.armed) begin
      release_cycle  = cycle;
      first_after[0] = null;
      first_after[1] = null;
      early.delete();
    end
    prev_rst_n = rst_n;
    for (int pc = 0; pc < 2; pc++) begin
      for (int p = 0; p < 2; p++) begin
        ext_cmd c;
        if (vif[pc].cmd_valid[p] !== 1'b1) continue;
        c       = new();
        c.cycle = cycle;
        c.pc    = pc;
        c.phase = p;
        c.kind  = vif[pc].cmd_kind[p];
        c.bank  = vif[pc].cmd_bank[p];
        c.row   = vif[pc].cmd_row[p];
        c.col   = vif[pc].cmd_col[p];
        if (release_cycle >= 0 && first_after[pc] == null) first_after[pc] = c;
        if (release_cycle >= 0 && cycle < release_cycle + EXT_QUIET_CYCLES) early.push_back(c);
        if (record) cmds.push_back(c);
      end
    end
  endfunction

  static function string text(ext_cmd c);
    return $sformatf("%s pc %0d bank %0d row %0d col %0d at cycle %0d phase %0d", c.kind.name(),
                     c.pc, c.bank, c.row, c.col, c.cycle, c.phase);
  endfunction
endclass

// =============================================================================
// Share windows
// =============================================================================
// R beats of every port are sampled every step cycles, so that every window
// of whole steps can be checked, not only back-to-back windows. A port with
// no read waiting to be presented on AR in a cycle is counted as idle, since
// a share target holds only while every port is backlogged.
class ext_share_log;
  longint step;
  longint points[$];
  longint beats[4][$];
  longint idle[4];
  longint cycles;

  function new(longint step);
    this.step = step;
  endfunction

  task run(cou_env env, int steps);
    for (int p = 0; p < 4; p++) beats[p].push_back(env.port[p].r_beats);
    points.push_back(env.cycle);
    for (int k = 0; k < steps; k++) begin
      for (longint c = 0; c < step; c++) begin
        env.wait_cycles(1);
        cycles++;
        for (int p = 0; p < 4; p++) begin
          if (!env.port[p].ar_busy && env.port[p].ar_pend.size() == 0) idle[p]++;
        end
      end
      for (int p = 0; p < 4; p++) beats[p].push_back(env.port[p].r_beats);
      points.push_back(env.cycle);
    end
  endtask

  function int windows(int length);
    return points.size() - length;
  endfunction

  // R beats per port in the window of length steps starting at step first
  function void window(int first, int length, output longint counts[4]);
    for (int p = 0; p < 4; p++) counts[p] = beats[p][first + length] - beats[p][first];
  endfunction
endclass

// Target shares of the backlogged ports (interface specification, Quality of
// service). A port's target is its weight share among the backlogged ports,
// capped at one half for a port that only reads, because its R channel
// carries one beat per cycle. The excess of the capped ports goes to the
// uncapped ones by weight, repeated until no share exceeds its cap. Ports
// outside the set get 0. The targets sum to less than one only when every
// weighted port of the set is capped.
localparam real EXT_READ_SHARE_CAP = 0.5;

function automatic void ext_target_shares(int weights[4], bit backlogged[4], bit reads_only[4],
                                          output real target[4]);
  bit capped[4] = '{default: 1'b0};
  bit changed   = 1'b1;
  while (changed) begin
    real left        = 1.0;
    real free_weight = 0.0;
    changed = 1'b0;
    for (int p = 0; p < 4; p++) begin
      target[p] = 0.0;
      if (!backlogged[p]) continue;
      if (capped[p]) begin
        target[p] = EXT_READ_SHARE_CAP;
        left     -= EXT_READ_SHARE_CAP;
      end else begin
        free_weight += real'(weights[p]);
      end
    end
    for (int p = 0; p < 4; p++) begin
      if (!backlogged[p] || capped[p] || free_weight == 0.0) continue;
      target[p] = left * real'(weights[p]) / free_weight;
    end
    for (int p = 0; p < 4; p++) begin
      if (backlogged[p] && !capped[p] && reads_only[p] && target[p] > EXT_READ_SHARE_CAP) begin
        capped[p] = 1'b1;
        changed   = 1'b1;
      end
    end
  end
endfunction

// Shares over every window of a share log, with every port backlogged. The
// specification asks for each share within 5% of its target share; this is
// read as a relative error, which is the stricter reading. The log counts R
// beats and the streams of these tests only read, so every port is capped
// as a reading port.
function automatic int ext_check_shares(cou_env env, string label, ext_share_log log, longint window,
                                        int weights[4], output longint all_beats);
  localparam real TOLERANCE = 0.05;
  int  length = int'(window / log.step);
  int  failed = 0;
  bit  every_port[4] = '{default: 1'b1};
  real targets[4];
  real target_sum = 0.0;
  all_beats = 0;
  ext_target_shares(weights, every_port, every_port, targets);
  for (int p = 0; p < 4; p++) begin
    target_sum += targets[p];
    if (targets[p] == 0.0) begin
      env.error($sformatf("%s: port %0d has a target share of 0, against which no relative error is defined", label, p));
      return 1;
    end
  end
  if (target_sum < 1.0 - 1e-9) begin
    env.error($sformatf("%s: target shares %.4f %.4f %.4f %.4f sum to %.4f, so shares among the four ports cannot meet them",
                        label, targets[0], targets[1], targets[2], targets[3], target_sum));
    failed++;
  end
  for (int k = 0; k < log.windows(length); k++) begin
    longint counts[4];
    longint total = 0;
    real    share[4];
    string  line = "";
    log.window(k, length, counts);
    for (int p = 0; p < 4; p++) total += counts[p];
    for (int p = 0; p < 4; p++) share[p] = (total == 0) ? 0.0 : real'(counts[p]) / real'(total);
    if (k % length == 0) all_beats += total;
    $display("%s window %0d (cycles %0d to %0d): port0 %.4f port1 %.4f port2 %.4f port3 %.4f, targets %.4f %.4f %.4f %.4f, %0d R beats, %.3f beats per cycle",
             label, k, log.points[k], log.points[k + length] - 1, share[0], share[1], share[2], share[3],
             targets[0], targets[1], targets[2], targets[3], total, real'(total) / real'(window));
    if (total == 0) begin
      env.error($sformatf("%s window %0d: expected R beats, seen none", label, k));
      failed++;
      continue;
    end
    for (int p = 0; p < 4; p++) begin
      real relative = (share[p] - targets[p]) / targets[p];
      if (relative > TOLERANCE || relative < -TOLERANCE) line = {line, $sformatf(" port %0d %.4f", p, share[p])};
    end
    if (line != "") begin
      env.error($sformatf("%s window %0d: shares outside 5%% of the target shares:%s", label, k, line));
      failed++;
    end
  end
  for (int p = 0; p < 4; p++) begin
    if (log.idle[p] != 0) begin
      env.error($sformatf("%s: port %0d had no read to present on AR in %0d of %0d cycles, so it was not backlogged",
                          label, p, log.idle[p], log.cycles));
    end
  end
  return failed;
endfunction
