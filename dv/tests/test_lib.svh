// =============================================================================
// test_lib.svh : shared helpers of the top-level tests
// =============================================================================

cou_ref_model  test_model;
cou_scoreboard test_sb;

// =============================================================================
// Setup and teardown
// =============================================================================
task automatic test_begin(cou_env env, longint watchdog_cycles);
  test_model = new();
  test_sb    = new(test_model, env);
  env.add_observer(test_sb);
  env.set_watchdog(watchdog_cycles);
endtask

task automatic wait_all(cou_env env);
  for (int p = 0; p < 4; p++) env.port[p].wait_idle();
endtask

// B comes at admission, so queued writes may still be on their way to the
// DRAM when the last response arrives; give them time to drain before the
// device model's end-of-test check.
task automatic test_finish(cou_env env);
  wait_all(env);
  env.wait_cycles(1000);
endtask

function automatic void expect_eq(cou_env env, string what, longint expected, longint seen);
  if (expected != seen) begin
    env.error($sformatf("%s: expected %0d (0x%0h), seen %0d (0x%0h)", what, expected, expected,
                        seen, seen));
  end
endfunction

function automatic void expect_at_least(cou_env env, string what, longint minimum, longint seen);
  if (seen < minimum) begin
    env.error($sformatf("%s: expected at least %0d, seen %0d", what, minimum, seen));
  end
endfunction

// =============================================================================
// Addresses and data
// =============================================================================
function automatic bit [29:0] block_address(bit pc, int vba, bit member, int row, int col);
  bit [29:0] addr = '0;
  addr[29:16] = 14'(row);
  addr[15:13] = 3'(vba);
  addr[12]    = pc;
  addr[11:7]  = 5'(col);
  addr[6]     = member;
  return addr;
endfunction

function automatic bit [511:0] random_data();
  bit [511:0] data;
  for (int i = 0; i < 16; i++) data[32*i +: 32] = $urandom;
  return data;
endfunction

function automatic bit [63:0] random_bytes();
  return {$urandom, $urandom};
endfunction

// Byte lanes of one beat
function automatic bit [63:0] beat_lanes(bit [29:0] addr, int len, int size, bit [1:0] burst,
                                         int beat);
  bit [29:0] a       = cou_ref_model::beat_address(addr, len, size, burst, beat);
  int        bytes   = 1 << size;
  int        low     = a % 64;
  int        high    = ((a & ~(bytes - 1)) % 64) + bytes - 1;
  bit [63:0] lanes   = '0;
  for (int k = low; k <= high; k++) lanes[k] = 1'b1;
  return lanes;
endfunction

// Write burst with random data; partial_pct of the beats get random strobes
function automatic cou_axi_txn new_write(bit [5:0] id, bit [29:0] addr, int len, int size = 6,
                                         bit [1:0] burst = 2'b01, bit user = 0,
                                         int partial_pct = 0);
  cou_axi_txn t = new();
  t.write = 1'b1;
  t.id    = id;
  t.addr  = addr;
  t.len   = 8'(len);
  t.size  = 3'(size);
  t.burst = burst;
  t.user  = user;
  for (int i = 0; i <= len; i++) begin
    bit [63:0] lanes = beat_lanes(addr, len, size, burst, i);
    if ($urandom_range(99) < partial_pct) lanes &= random_bytes();
    t.data.push_back(random_data());
    t.strb.push_back(lanes);
  end
  return t;
endfunction

function automatic cou_axi_txn new_read(bit [5:0] id, bit [29:0] addr, int len, int size = 6,
                                        bit [1:0] burst = 2'b01, bit user = 0);
  cou_axi_txn t = new();
  t.write = 1'b0;
  t.id    = id;
  t.addr  = addr;
  t.len   = 8'(len);
  t.size  = 3'(size);
  t.burst = burst;
  t.user  = user;
  return t;
endfunction

// =============================================================================
// Registers
// =============================================================================
task automatic reg_write(cou_env env, bit [11:0] addr, bit [31:0] data);
  bit slverr;
  env.apb.write(addr, data, slverr);
  if (slverr) env.error($sformatf("APB write 0x%03h = 0x%08h: unexpected PSLVERR", addr, data));
  else test_model.apb_write(addr, data);
endtask

task automatic reg_read(cou_env env, bit [11:0] addr, output bit [31:0] data);
  bit slverr;
  env.apb.read(addr, data, slverr);
  if (slverr) env.error($sformatf("APB read 0x%03h: unexpected PSLVERR", addr));
endtask

task automatic reg_expect(cou_env env, bit [11:0] addr, bit [31:0] expected, string what);
  bit [31:0] data;
  reg_read(env, addr, data);
  if (data !== expected) begin
    env.error($sformatf("%s (0x%03h): expected 0x%08h, seen 0x%08h", what, addr, expected, data));
  end
endtask

// Poll STATUS.ready after a reset
task automatic wait_ready(cou_env env, int max_polls = 100);
  bit [31:0] status;
  env.wait_cycles(60);
  for (int i = 0; i < max_polls; i++) begin
    reg_read(env, cou_ref_model::REG_STATUS, status);
    if (status[1]) return;
    env.wait_cycles(20);
  end
  env.error($sformatf("STATUS.ready still 0 after %0d polls", max_polls));
endtask

// =============================================================================
// Random column traffic
// =============================================================================
class test_flag;
  bit value;
endclass

class test_traffic;
  bit [29:0] hot[$];
  int        rows        = 8;
  int        hot_pct     = 50;
  int        write_pct   = 50;
  int        partial_pct = 20;
  int        illegal_pct = 0;
  int        max_id      = 3;
  bit        pc_only     = 0;
  bit        pc_value    = 0;
  int        illegal;

  function new(int hot_blocks);
    for (int i = 0; i < hot_blocks; i++) begin
      hot.push_back(block_address($urandom_range(1), $urandom_range(7), $urandom_range(1),
                                  $urandom_range(rows - 1), $urandom_range(31)));
    end
  endfunction

  virtual function bit [29:0] base_block();
    bit [29:0] a;
    if (hot.size() > 0 && $urandom_range(99) < hot_pct) a = hot[$urandom_range(hot.size() - 1)];
    else a = block_address($urandom_range(1), $urandom_range(7), $urandom_range(1),
                           $urandom_range(rows - 1), $urandom_range(31));
    if (pc_only) a[12] = pc_value;
    return a;
  endfunction

  // Beats of a given size that fit between an address and the end of its 4 KB block
  static function int room_beats(bit [29:0] addr, int size);
    return (4096 - ((addr & ~((1 << size) - 1)) % 4096)) >> size;
  endfunction

  // A burst the specification calls illegal: across 4 KB, a WRAP of a bad
  // length or start, a FIXED of more than 16 beats, or AxSIZE above 6
  function cou_axi_txn illegal_burst(bit write, bit [5:0] id, bit [29:0] base);
    int         kind = $urandom_range(3);
    bit [29:0]  addr = base & ~30'hFFF;
    int         size = 6;
    int         len;
    bit [1:0]   burst = 2'b01;
    illegal++;
    case (kind)
      0: begin
        addr = addr + 30'(64 * $urandom_range(1, 63));
        len  = room_beats(addr, 6) + $urandom_range(7);
      end
      1: begin
        int lens[4] = '{2, 5, 6, 31};
        size  = 3 + $urandom_range(3);
        burst = 2'b10;
        len   = lens[$urandom_range(3)];
        addr  = base;
        if ($urandom_range(1) == 1) begin
          len  = 7;
          addr = base + 30'(1 << (size - 1));
        end
      end
      2: begin
        burst = 2'b00;
        len   = 16 + $urandom_range(15);
        addr  = base;
      end
      default: begin
        size = 7;
        len  = $urandom_range(3);
        addr = base;
      end
    endcase
    if (write) return new_write(id, addr, len, size, burst, 0, 0);
    return new_read(id, addr, len, size, burst);
  endfunction

  // One legal column burst inside the 4 KB block of a random base. Every
  // AxSIZE of 0 to 6 is drawn for INCR, WRAP and FIXED, and INCR runs up to
  // 256 beats or the end of the 4 KB block.
  virtual function cou_axi_txn next();
    bit [29:0]  base  = base_block();
    bit [29:0]  addr;
    int         kind  = $urandom_range(99);
    int         size;
    int         len;
    bit [1:0]   burst;
    bit         write = ($urandom_range(99) < write_pct);
    bit [5:0]   id    = 6'($urandom_range(max_id));
    int         room;
    if ($urandom_range(99) < illegal_pct) return illegal_burst(write, id, base);
    if (kind < 35) begin
      size  = 6;
      burst = 2'b01;
      addr  = base;
      room  = room_beats(addr, size);
      len   = $urandom_range((room < 8 ? room : 8) - 1);
    end else if (kind < 42) begin
      // Unaligned start of a full-width INCR
      size  = 6;
      burst = 2'b01;
      addr  = base + $urandom_range(1, 63);
      room  = room_beats(addr, size);
      len   = $urandom_range((room < 8 ? room : 8) - 1);
    end else if (kind < 58) begin
      size  = $urandom_range(5);
      burst = 2'b01;
      addr  = base + $urandom_range(63);
      len   = $urandom_range(15);
      room  = room_beats(addr, size);
      if (len > room - 1) len = room - 1;
    end else if (kind < 63) begin
      // Long INCR, up to the AXI4 limit of 256 beats
      size  = $urandom_range(6);
      burst = 2'b01;
      addr  = base + (30'($urandom_range(63)) & ~30'((1 << size) - 1));
      room  = room_beats(addr, size);
      len   = $urandom_range(16, 255);
      if (len > room - 1) len = room - 1;
    end else if (kind < 83) begin
      int lens[4] = '{1, 3, 7, 15};
      size  = $urandom_range(6);
      burst = 2'b10;
      len   = lens[$urandom_range(3)];
      addr  = base + (30'($urandom_range(63)) & ~30'((1 << size) - 1));
    end else begin
      size  = $urandom_range(6);
      burst = 2'b00;
      len   = $urandom_range(15);
      addr  = base + $urandom_range(63);
    end
    if (write) return new_write(id, addr, len, size, burst, 0, partial_pct);
    return new_read(id, addr, len, size, burst);
  endfunction
endclass

// Port knobs for random backpressure and gaps
function automatic void random_knobs(cou_env env, int port, int max_gap, int min_ready);
  env.port[port].aw_gap_pct  = $urandom_range(max_gap);
  env.port[port].ar_gap_pct  = $urandom_range(max_gap);
  env.port[port].w_gap_pct   = $urandom_range(max_gap);
  env.port[port].w_delay     = $urandom_range(4);
  env.port[port].r_ready_pct = min_ready + $urandom_range(100 - min_ready);
  env.port[port].b_ready_pct = min_ready + $urandom_range(100 - min_ready);
endfunction

function automatic void quiet_knobs(cou_env env, int port);
  env.port[port].aw_gap_pct  = 0;
  env.port[port].ar_gap_pct  = 0;
  env.port[port].w_gap_pct   = 0;
  env.port[port].w_delay     = 0;
  env.port[port].r_ready_pct = 100;
  env.port[port].b_ready_pct = 100;
endfunction

// =============================================================================
// Device contents against the model
// =============================================================================
function automatic void check_device_block(cou_env env, bit [29:0] addr, string what);
  cou_ref_value v;
  bit [575:0]   expected;
  bit [575:0]   seen;
  bit           pc   = cou_ref_model::addr_pc(addr);
  bit [3:0]     bank = cou_ref_model::addr_bank(addr);
  bit [13:0]    row  = cou_ref_model::addr_row(addr);
  bit [4:0]     col  = cou_ref_model::addr_col(addr);
  if (!test_sb.expected_block(addr, v)) begin
    env.error($sformatf("%s: block 0x%08h still has writes in flight", what, addr));
    return;
  end
  expected = v.stored(test_model);
  seen     = env.dram[pc].peek(bank, row, col);
  for (int w = 0; w < 8; w++) begin
    bit [71:0] known = '1;
    for (int k = 0; k < 8; k++) if (v.unknown[8*w + k]) known = '0;
    if (((expected[72*w +: 72] ^ seen[72*w +: 72]) & known) != '0) begin
      env.error($sformatf("%s: device word %0d of block 0x%08h (pc %0d bank %0d row %0d col %0d): expected 0x%018h, seen 0x%018h",
                          what, w, addr, pc, bank, row, col, expected[72*w +: 72], seen[72*w +: 72]));
    end
  end
endfunction

// Wait until the device holds what the model expects, since B comes at admission
task automatic wait_device_block(cou_env env, bit [29:0] addr, int max_cycles = 2000);
  cou_ref_value v;
  bit           pc   = cou_ref_model::addr_pc(addr);
  bit [3:0]     bank = cou_ref_model::addr_bank(addr);
  bit [13:0]    row  = cou_ref_model::addr_row(addr);
  bit [4:0]     col  = cou_ref_model::addr_col(addr);
  if (!test_sb.expected_block(addr, v)) begin
    env.error($sformatf("block 0x%08h still has writes in flight", addr));
    return;
  end
  for (int i = 0; i < max_cycles; i++) begin
    if (env.dram[pc].peek(bank, row, col) == v.stored(test_model)) return;
    env.wait_cycles(1);
  end
  check_device_block(env, addr, $sformatf("device contents %0d cycles after B", max_cycles));
endtask

// =============================================================================
// PHY command watch: commands to one bank and row of a pseudo-channel
// =============================================================================
class test_cmd_watch;
  virtual cou_phy_bus_if vif[2];
  bit [18:0]             rows[$];
  bit [18:0]             control_rows[$];
  int                    hits;
  int                    control_hits;
  string                 first_hit;

  function new(cou_env env);
    vif[0] = env.phy[0].vif;
    vif[1] = env.phy[1].vif;
  endfunction

  // Any command to (pc, bank, row) counts
  function void add(bit pc, bit [3:0] bank, bit [13:0] row);
    rows.push_back({pc, bank, row});
  endfunction

  // Rows that legal accesses must reach, to show the watch sees commands
  function void add_control(bit pc, bit [3:0] bank, bit [13:0] row);
    control_rows.push_back({pc, bank, row});
  endfunction

  task run();
    forever begin
      @(posedge vif[0].clk);
      for (int pc = 0; pc < 2; pc++) begin
        for (int p = 0; p < 2; p++) begin
          if (vif[pc].cmd_valid[p] && vif[pc].cmd_kind[p] inside {CMD_ACT, CMD_RD, CMD_RDA, CMD_WR, CMD_WRA}) begin
            bit [18:0] k = {1'(pc), vif[pc].cmd_bank[p], vif[pc].cmd_row[p]};
            foreach (control_rows[i]) if (control_rows[i] == k) control_hits++;
            foreach (rows[i]) begin
              if (rows[i] == k) begin
                hits++;
                if (first_hit == "") begin
                  first_hit = $sformatf("%s pc %0d bank %0d row %0d col %0d", vif[pc].cmd_kind[p].name(),
                                        pc, vif[pc].cmd_bank[p], vif[pc].cmd_row[p],
                                        vif[pc].cmd_col[p]);
                end
              end
            end
          end
        end
      end
    end
  endtask
endclass
