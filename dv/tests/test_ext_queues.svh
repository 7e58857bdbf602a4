// =============================================================================
// test_ext_queues.svh : column queues filled on both pseudo-channels
// =============================================================================

// Write bursts of the two fills, for the scoreboard count
localparam int EXT_FILL_WRITES = 2 * 4 * 12 * 2;

// Occupancy of the column read and write queues of each pseudo-channel, from
// the cover module bound to each column scheduler
class ext_queue_peak;
  int     peak_rd[2];
  int     peak_wr[2];
  longint full_rd[2];
  longint full_wr[2];
  bit     record;

  function void clear();
    for (int pc = 0; pc < 2; pc++) begin
      peak_rd[pc] = 0;
      peak_wr[pc] = 0;
      full_rd[pc] = 0;
      full_wr[pc] = 0;
    end
  endfunction

  function void sample(int pc, bit rd_full, int rd_used, bit wr_full, int wr_used);
    if (rd_used > peak_rd[pc]) peak_rd[pc] = rd_used;
    if (wr_used > peak_wr[pc]) peak_wr[pc] = wr_used;
    if (rd_full) full_rd[pc]++;
    if (wr_full) full_wr[pc]++;
  endfunction

  function string text();
    return $sformatf("PC0 read queue peak %0d of 64 (full %0d cycles), write queue peak %0d of 32 (full %0d cycles); PC1 read peak %0d (full %0d cycles), write peak %0d (full %0d cycles)",
                     peak_rd[0], full_rd[0], peak_wr[0], full_wr[0], peak_rd[1], full_rd[1], peak_wr[1],
                     full_wr[1]);
  endfunction
endclass

task automatic ext_queue_watch(cou_env env, ext_queue_peak q);
  forever begin
    @(negedge env.sys.clk);
    if (!q.record || tb_top.dut.i_rst_n !== 1'b1) continue;
    q.sample(0, tb_top.dut.g_pc[0].u_pc.u_col_sched.u_cov_col_queues.i_rd_full,
             $countones(tb_top.dut.g_pc[0].u_pc.u_col_sched.u_cov_col_queues.i_rd_valid),
             tb_top.dut.g_pc[0].u_pc.u_col_sched.u_cov_col_queues.i_wr_full,
             $countones(tb_top.dut.g_pc[0].u_pc.u_col_sched.u_cov_col_queues.i_wr_valid));
    q.sample(1, tb_top.dut.g_pc[1].u_pc.u_col_sched.u_cov_col_queues.i_rd_full,
             $countones(tb_top.dut.g_pc[1].u_pc.u_col_sched.u_cov_col_queues.i_rd_valid),
             tb_top.dut.g_pc[1].u_pc.u_col_sched.u_cov_col_queues.i_wr_full,
             $countones(tb_top.dut.g_pc[1].u_pc.u_col_sched.u_cov_col_queues.i_wr_valid));
  end
endtask

// Every port sends reads, then writes, of one beat each to bank A of one VBA
// on both pseudo-channels, every one to a row of its own, so each is a row
// miss and the bank serves about one per tRC while admission runs at one per
// cycle. Reads go to VBA 5 and writes to VBA 6, rows from row_base.
task automatic ext_fill_queues(cou_env env, ext_queue_peak q, int row_base, int reads_per_port,
                               int writes_per_port, output bit ok);
  int n = 0;
  q.clear();
  q.record = 1;
  // One pseudo-channel at a time, because a port holds at most 32 read
  // bursts, which over both would leave about 16 per port on each
  for (int pc = 0; pc < 2; pc++) begin
    for (int p = 0; p < 4; p++) begin
      for (int i = 0; i < reads_per_port; i++) begin
        bit [29:0] a = block_address(1'(pc), 5, 0, row_base + n, n % 32);
        void'(ext_preload(env, a));
        env.port[p].submit(new_read(6'(i % 8), a, 0));
        n++;
      end
    end
    ext_wait_idle(env, 40000, ok);
    if (!ok) begin
      env.error($sformatf("column reads of the PC%0d queue fill not done within 40000 cycles", pc));
      q.record = 0;
      return;
    end
  end
  n = 0;
  for (int p = 0; p < 4; p++) begin
    for (int i = 0; i < writes_per_port; i++) begin
      for (int pc = 0; pc < 2; pc++) begin
        env.port[p].submit(new_write(6'(i % 4), block_address(1'(pc), 6, 0, row_base + n, n % 32), 0));
        n++;
      end
    end
  end
  ext_wait_idle(env, 40000, ok);
  if (!ok) env.error("column writes of the queue fill not done within 40000 cycles");
  env.wait_cycles(2000);
  q.record = 0;
endtask

// The reservations of the maintenance requester (QOS_RESERVE4, 4 read and 4
// write entries at reset) are free entries that no client may take, so with
// maintenance idle the column queues stop 4 short of full. The fill is run
// at the reset reservations, where that limit is checked, and then with
// QOS_RESERVE4 at 0, where every queue of both pseudo-channels must be full.
task automatic ext_full_queues_fill(cou_env env);
  localparam int MAINT_RESERVE = 32'h0404;
  ext_queue_peak q = new();
  bit            ok;
  fork
    ext_queue_watch(env, q);
  join_none

  ext_fill_queues(env, q, 4000, 24, 12, ok);
  $display("FULL_QUEUES fill at the reset reservations (maintenance 4 read and 4 write entries): %s",
           q.text());
  for (int pc = 0; pc < 2; pc++) begin
    if (q.peak_rd[pc] > 60 || q.peak_wr[pc] > 28) begin
      env.error($sformatf("PC%0d column queues with QOS_RESERVE4 at reset and maintenance idle: expected at most 60 reads and 28 writes, seen %0d and %0d",
                          pc, q.peak_rd[pc], q.peak_wr[pc]));
    end
    expect_at_least(env, $sformatf("PC%0d read queue peak at the reset reservations", pc), 60, q.peak_rd[pc]);
    expect_at_least(env, $sformatf("PC%0d write queue peak at the reset reservations", pc), 28, q.peak_wr[pc]);
  end

  reg_write(env, cou_ref_model::REG_QOS_RESERVE + 12'(4 * MAINT_REQ), 32'h0);
  ext_fill_queues(env, q, 4200, 24, 12, ok);
  reg_write(env, cou_ref_model::REG_QOS_RESERVE + 12'(4 * MAINT_REQ), MAINT_RESERVE);
  $display("FULL_QUEUES fill with QOS_RESERVE4 at 0: %s", q.text());
  for (int pc = 0; pc < 2; pc++) begin
    expect_at_least(env, $sformatf("cycles with the PC%0d column read queue full (c_col_read_queue_full)", pc), 1,
                    q.full_rd[pc]);
    expect_at_least(env, $sformatf("cycles with the PC%0d column write queue full (c_col_write_queue_full)", pc),
                    1, q.full_wr[pc]);
  end
endtask
