// =============================================================================
// test_row_lib.svh : helpers of the row path and refresh tests
// =============================================================================

// Registers of the refresh engine
localparam bit [11:0] ROW_REG_REF_CTRL      = 12'h170;
localparam bit [11:0] ROW_REG_REF_POSTPONED = 12'h174;
localparam bit [11:0] ROW_REG_REF_FORCED    = 12'h178;

// Requirement targets
localparam real ROW_UTIL_TARGET     = 0.90;
localparam real ROW_OVERHEAD_TARGET = 0.037;
localparam int  ROW_READ_BOUND      = 600;

// =============================================================================
// Monitor snapshots
// =============================================================================
class row_snap;
  longint col_cmds[2];
  longint rd_cmds[2];
  longint wr_cmds[2];
  longint loose[2];
  longint seqs_rd[2];
  longint seqs_wr[2];
  longint spaced[2];
  longint broken[2];
  longint refs[2];
  longint cycle;

  function new(cou_env env);
    cycle = env.cycle;
    for (int pc = 0; pc < 2; pc++) begin
      cou_cmd_monitor m = env.dram[pc].mon;
      col_cmds[pc] = m.col_cmds;
      rd_cmds[pc]  = m.rd_cmds;
      wr_cmds[pc]  = m.wr_cmds;
      loose[pc]    = m.loose_cols;
      seqs_rd[pc]  = m.seqs_rd;
      seqs_wr[pc]  = m.seqs_wr;
      spaced[pc]   = m.seqs_spaced;
      broken[pc]   = m.broken;
      refs[pc]     = m.ref_cmds;
    end
  endfunction
endclass

// Counts between two snapshots
class row_delta;
  longint col_cmds[2];
  longint rd_cmds[2];
  longint wr_cmds[2];
  longint loose[2];
  longint seqs_rd[2];
  longint seqs_wr[2];
  longint spaced[2];
  longint broken[2];
  longint refs[2];
  longint cycles;

  function new(row_snap a, row_snap b);
    cycles = b.cycle - a.cycle;
    for (int pc = 0; pc < 2; pc++) begin
      col_cmds[pc] = b.col_cmds[pc] - a.col_cmds[pc];
      rd_cmds[pc]  = b.rd_cmds[pc] - a.rd_cmds[pc];
      wr_cmds[pc]  = b.wr_cmds[pc] - a.wr_cmds[pc];
      loose[pc]    = b.loose[pc] - a.loose[pc];
      seqs_rd[pc]  = b.seqs_rd[pc] - a.seqs_rd[pc];
      seqs_wr[pc]  = b.seqs_wr[pc] - a.seqs_wr[pc];
      spaced[pc]   = b.spaced[pc] - a.spaced[pc];
      broken[pc]   = b.broken[pc] - a.broken[pc];
      refs[pc]     = b.refs[pc] - a.refs[pc];
    end
  endfunction

  // Data-bus utilization of both pseudo-channels, one data cycle per column
  function real utilization();
    if (cycles == 0) return 0.0;
    return real'(col_cmds[0] + col_cmds[1]) / real'(2 * cycles);
  endfunction

  function string text(int pc);
    return $sformatf("PC%0d: %0d column commands (%0d RD, %0d WR), %0d RD_row and %0d WR_row sequences, %0d columns outside sequences, %0d incomplete, %0d with a column spacing above tCCDS, %0d REFPB",
                     pc, col_cmds[pc], rd_cmds[pc], wr_cmds[pc], seqs_rd[pc], seqs_wr[pc], loose[pc],
                     broken[pc], spaced[pc], refs[pc]);
  endfunction
endclass

task automatic row_settle(cou_env env, int cycles = 300);
  wait_all(env);
  env.wait_cycles(cycles);
endtask

// =============================================================================
// Bursts
// =============================================================================
// Base address of the 4 KB block n of a region, rotating over the
// pseudo-channels and then the VBAs as the address map does
function automatic bit [29:0] row_block(int row, int n);
  return block_address(1'(n % 2), (n / 2) % 8, 0, row + n / 16, 0);
endfunction

function automatic cou_axi_txn row_read(bit [5:0] id, bit [29:0] base);
  return new_read(id, base, 63, 6, 2'b01, 1);
endfunction

function automatic cou_axi_txn row_write(bit [5:0] id, bit [29:0] base);
  return new_write(id, base, 63, 6, 2'b01, 1);
endfunction

// Pieces of a write burst with a partially strobed word, from the model
function automatic int row_partial_pieces(cou_axi_txn t);
  cou_ref_burst b = test_model.decode(t.port, 1, t.addr, t.len, t.size, t.burst, t.user, t.data,
                                      t.strb);
  int n = 0;
  foreach (b.pieces[i]) begin
    bit partial = 0;
    for (int w = 0; w < 8; w++) begin
      bit [7:0] s = b.pieces[i].strb[8*w +: 8];
      if (s != 8'h00 && s != 8'hFF) partial = 1;
    end
    if (partial) n++;
  end
  return n;
endfunction

function automatic int row_pieces(cou_axi_txn t);
  cou_ref_burst b = test_model.decode(t.port, t.write, t.addr, t.len, t.size, t.burst, t.user,
                                      t.data, t.strb);
  return b.pieces.size();
endfunction

// Device contents of every block of a 4 KB block against the model
task automatic row_check_device(cou_env env, bit [29:0] base, string what);
  for (int i = 0; i < 64; i++) wait_device_block(env, base + 30'(64 * i));
  for (int i = 0; i < 64; i++) check_device_block(env, base + 30'(64 * i), what);
endtask

// =============================================================================
// Row read streams
// =============================================================================
// One port reads consecutive 4 KB blocks of its own region with the row
// hint, so its requests rotate over both pseudo-channels and every VBA.
// row_pct below 100 mixes in column reads of 8 blocks.
class row_stream;
  int       port;
  int       row_base;
  int       rows      = 2;
  int       depth     = 8;
  int       ids       = 8;
  int       row_pct   = 100;
  int       only_pc   = -1;
  int       only_vba  = -1;
  bit       stop;
  int       next_block;
  bit [5:0] next_id;
  longint   beats;
  longint   row_bursts;
  longint   col_bursts;

  // Row reads in flight, for the wait of each from AR to RLAST
  cou_axi_txn inflight[$];
  longint     row_wait_sum;
  longint     row_waits;

  function new(int port, int row_base);
    this.port     = port;
    this.row_base = row_base;
  endfunction

  function void preload(cou_env env);
    for (int r = 0; r < rows; r++) begin
      for (int pc = 0; pc < 2; pc++) begin
        for (int vba = 0; vba < 8; vba++) ext_preload_row(env, 1'(pc), vba, row_base + r);
      end
    end
  endfunction

  function bit [29:0] next_base();
    bit [29:0] a;
    do begin
      a = row_block(row_base, next_block);
      next_block = (next_block + 1) % (16 * rows);
    end while ((only_pc >= 0 && a[12] != 1'(only_pc)) || (only_vba >= 0 && a[15:13] != 3'(only_vba)));
    return a;
  endfunction

  function cou_axi_txn next();
    bit [29:0]  base = next_base();
    bit [5:0]   id   = next_id;
    cou_axi_txn t;
    next_id = 6'((next_id + 1) % ids);
    if ($urandom_range(99) < row_pct) begin
      t = row_read(id, base);
      row_bursts++;
      inflight.push_back(t);
    end else begin
      t = new_read(id, base + 30'(512 * $urandom_range(7)), 7);
      col_bursts++;
    end
    beats += t.num_beats();
    return t;
  endfunction

  function void retire();
    for (int i = inflight.size() - 1; i >= 0; i--) begin
      if (!inflight[i].done) continue;
      if (!inflight[i].abandoned) begin
        row_wait_sum += inflight[i].done_cycle - inflight[i].accept_cycle;
        row_waits++;
      end
      inflight.delete(i);
    end
  endfunction

  function longint mean_row_wait();
    return (row_waits == 0) ? 0 : row_wait_sum / row_waits;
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

task automatic row_start_streams(cou_env env, row_stream streams[$]);
  foreach (streams[i]) begin
    automatic row_stream s = streams[i];
    fork
      s.run(env);
    join_none
  end
endtask

task automatic row_stop_streams(cou_env env, row_stream streams[$]);
  bit ok;
  foreach (streams[i]) streams[i].stop = 1;
  ext_wait_idle(env, 40000, ok);
  if (!ok) env.error("streams not drained within 40000 cycles of their stop");
endtask

// =============================================================================
// Refresh
// =============================================================================
task automatic row_refresh_enable(cou_env env, bit enable);
  bit [31:0] ctrl;
  reg_read(env, cou_ref_model::REG_CTRL, ctrl);
  ctrl[1] = enable;
  ctrl[8] = 0;
  reg_write(env, cou_ref_model::REG_CTRL, ctrl);
endtask

// Cycle of the latest REFPB to a bank at or after a cycle, -1 if none
function automatic longint row_ref_after(cou_env env, bit pc, int bank, longint cycle);
  cou_cmd_monitor m = env.dram[pc].mon;
  for (int i = 0; i < m.ref_time.size(); i++) begin
    if (m.ref_bank[i] == bank && m.ref_time[i] / 2 >= cycle) return m.ref_time[i] / 2;
  end
  return -1;
endfunction

// Banks with a REFPB in [first, last] cycles
function automatic bit [15:0] row_refreshed(cou_env env, bit pc, longint first, longint last);
  cou_cmd_monitor m = env.dram[pc].mon;
  bit [15:0] banks = '0;
  foreach (m.ref_time[i]) begin
    if (m.ref_time[i] / 2 >= first && m.ref_time[i] / 2 <= last) banks[m.ref_bank[i]] = 1'b1;
  end
  return banks;
endfunction

// Wait for the next REFPB on a pseudo-channel, seen mid-cycle; -1 at the limit
task automatic row_wait_refpb(cou_env env, bit pc, longint limit, output longint cycle,
                              output int bank);
  longint start = env.cycle;
  cycle = -1;
  bank  = -1;
  while (env.cycle - start < limit) begin
    @(negedge env.sys.clk);
    for (int p = 0; p < 2; p++) begin
      if (env.phy[pc].vif.cmd_valid[p] === 1'b1 && env.phy[pc].vif.cmd_kind[p] == CMD_REFPB) begin
        cycle = env.cycle;
        bank  = env.phy[pc].vif.cmd_bank[p];
        return;
      end
    end
  end
endtask

// Recognised sequences of a pseudo-channel whose first column is in [first, last] tCK
function automatic void row_seqs_in(cou_env env, bit pc, longint first, longint last,
                                    ref cou_row_seq found[$]);
  cou_cmd_monitor m = env.dram[pc].mon;
  foreach (m.seqs[i]) begin
    if (m.seqs[i].first_col >= first && m.seqs[i].first_col <= last) found.push_back(m.seqs[i]);
  end
endfunction
