// =============================================================================
// test_adm_reset.svh : core reset in the middle of row streams
// =============================================================================

// R beats and B responses per port from a given cycle on
class adm_response_count extends cou_axi_observer;
  longint from = -1;
  longint r_beats[4];
  longint b_count[4];
  int     r_ids[4][$];

  function void aw_accepted(int port, cou_axi_txn t, longint cycle);
  endfunction

  function void w_done(int port, cou_axi_txn t, longint cycle);
  endfunction

  function void b_received(int port, bit [5:0] id, bit [1:0] resp, longint cycle);
    if (from >= 0 && cycle >= from) b_count[port]++;
  endfunction

  function void ar_accepted(int port, cou_axi_txn t, longint cycle);
  endfunction

  function void r_received(int port, bit [5:0] id, bit [511:0] data, bit [1:0] resp, bit last,
                           longint cycle);
    if (from < 0 || cycle < from) return;
    r_beats[port]++;
    if (r_ids[port].size() < 256) r_ids[port].push_back(int'(id));
  endfunction

  function void core_reset(longint cycle);
  endfunction
endclass

// =============================================================================
// reset_mid_row_stream
// =============================================================================
// All four ports stream RD_row over both pseudo-channels at weights 8/4/2/2,
// ports 2 and 3 with 64-byte reads of their own between the rows. A core
// reset falls in the middle of the streams, with rows outstanding on every
// port. Held during the reset and presented in the first cycle the ports
// accept after it: a 64-byte read on port 0, a RD_row on port 1 and a 64-byte
// write on port 2, on IDs the streams never use. Each must be accepted in that
// cycle and complete with its data checked by the scoreboard, and the written
// block is read back. From the end of the reset, the ports must return
// exactly the beats and responses of these bursts and nothing that was in
// flight before it.
task automatic test_adm_reset_mid_row_stream(cou_env env);
  localparam int     ROW_BASE      = 1480;
  localparam int     FRESH_ROW     = 1496;
  localparam longint HANG          = 30000;
  localparam int     READER_GAP    = 60;
  int                weights[4] = '{8, 4, 2, 2};
  int                reset_cycles = 2 + $urandom_range(14);
  row_stream         streams[$];
  adm_response_count count;
  test_flag          stop = new();
  cou_axi_txn        first_read;
  cou_axi_txn        first_row;
  cou_axi_txn        first_write;
  cou_axi_txn        read_back;
  int                rows_at_reset[4];
  int                abandoned = 0;
  longint            first_cycle;
  longint            expected_r;
  bit                ok;
  test_begin(env, 200000);
  wait_ready(env);

  for (int p = 0; p < 4; p++) begin
    row_stream s = new(p, ROW_BASE + 4 * p);
    reg_write(env, cou_ref_model::REG_QOS_WEIGHT + 12'(4 * p), weights[p]);
    s.depth = 12;
    s.preload(env);
    streams.push_back(s);
  end
  ext_preload_row(env, 0, 2, FRESH_ROW);
  ext_preload_row(env, 1, 5, FRESH_ROW);
  count = new();
  env.add_observer(count);
  row_start_streams(env, streams);

  // 64-byte reads between the rows of ports 2 and 3
  for (int i = 0; i < 2; i++) begin
    automatic int q = 2 + i;
    fork
      while (!stop.value) begin
        bit [29:0] addr = block_address(1'($urandom_range(1)), $urandom_range(7), 1'($urandom_range(1)),
                                        ROW_BASE + 4 * q + $urandom_range(1), $urandom_range(31));
        env.port[q].submit(new_read(6'(16 + $urandom_range(3)), addr, 0));
        env.wait_cycles(READER_GAP + $urandom_range(READER_GAP));
      end
    join_none
  end
  env.wait_cycles(3000 + $urandom_range(3000));

  // Rows of every port in flight at the reset
  stop.value = 1;
  foreach (streams[i]) streams[i].stop = 1;
  env.wait_cycles(1);
  foreach (streams[i]) begin
    rows_at_reset[i] = 0;
    foreach (streams[i].inflight[k]) if (!streams[i].inflight[k].done) rows_at_reset[i]++;
  end
  fork
    env.core_reset(reset_cycles);
  join_none
  ext_wait_rst_n(env, 1'b0);
  for (int p = 0; p < 4; p++) begin
    foreach (streams[p].inflight[k]) if (streams[p].inflight[k].abandoned) abandoned++;
  end
  first_read  = new_read(6'd40, block_address(0, 2, 1, FRESH_ROW, $urandom_range(31)), 0);
  first_row   = row_read(6'd41, block_address(1, 5, 0, FRESH_ROW, 0));
  first_write = new_write(6'd42, block_address(1, 6, $urandom_range(1), FRESH_ROW, $urandom_range(31)), 0);
  env.port[0].submit(first_read);
  env.port[1].submit(first_row);
  env.port[2].submit(first_write);
  ext_wait_rst_n(env, 1'b1);
  first_cycle = env.cycle;
  count.from  = first_cycle;
  env.info($sformatf("core reset of %0d cycles ended, first cycle %0d; RD_row in flight at the reset per port %0d %0d %0d %0d, %0d stream rows abandoned",
                     reset_cycles, first_cycle, rows_at_reset[0], rows_at_reset[1], rows_at_reset[2],
                     rows_at_reset[3], abandoned));
  for (int p = 0; p < 4; p++) begin
    if (rows_at_reset[p] == 0) env.error($sformatf("port %0d had no RD_row in flight at the reset", p));
  end

  // First accesses
  ext_wait_done(env, first_read, HANG, ok);
  if (ok) ext_wait_done(env, first_row, HANG, ok);
  if (ok) ext_wait_done(env, first_write, HANG, ok);
  if (!ok) env.error($sformatf("bursts presented in the first cycle after the reset not done within %0d cycles", HANG));
  expect_eq(env, "64-byte read on port 0 accepted in the first cycle after the reset", first_cycle,
            first_read.accept_cycle);
  expect_eq(env, "RD_row on port 1 accepted in the first cycle after the reset", first_cycle,
            first_row.accept_cycle);
  expect_eq(env, "64-byte write on port 2 accepted in the first cycle after the reset", first_cycle,
            first_write.accept_cycle);
  expect_eq(env, "64-byte write response", 0, first_write.bresp);
  $display("RESET_MID_ROW_STREAM reset of %0d cycles in 8/4/2/2 row streams: first-cycle read done after %0d cycles, RD_row after %0d, write B after %0d",
           reset_cycles, first_read.done_cycle - first_cycle, first_row.done_cycle - first_cycle,
           first_write.done_cycle - first_cycle);

  // Read back of the write
  env.wait_cycles(1000);
  read_back = new_read(6'd43, first_write.addr, 0);
  env.port[3].submit(read_back);
  ext_wait_done(env, read_back, HANG, ok);
  if (!ok) env.error("read back of the first-cycle write not done");
  else if (read_back.rdata[0] != first_write.data[0]) begin
    env.error($sformatf("read back of 0x%08h: expected %h, seen %h", first_write.addr, first_write.data[0],
                        read_back.rdata[0]));
  end
  env.wait_cycles(2000);

  // Nothing from before the reset
  expected_r = 1 + 64 + 1;
  $display("RESET_MID_ROW_STREAM after the reset: R beats per port %0d %0d %0d %0d (expected 1 64 0 1), B per port %0d %0d %0d %0d (expected 0 0 1 0)",
           count.r_beats[0], count.r_beats[1], count.r_beats[2], count.r_beats[3], count.b_count[0],
           count.b_count[1], count.b_count[2], count.b_count[3]);
  expect_eq(env, "port 0 R beats after the reset", 1, count.r_beats[0]);
  expect_eq(env, "port 1 R beats after the reset", 64, count.r_beats[1]);
  expect_eq(env, "port 2 R beats after the reset", 0, count.r_beats[2]);
  expect_eq(env, "port 3 R beats after the reset", 1, count.r_beats[3]);
  expect_eq(env, "port 0 B after the reset", 0, count.b_count[0]);
  expect_eq(env, "port 1 B after the reset", 0, count.b_count[1]);
  expect_eq(env, "port 2 B after the reset", 1, count.b_count[2]);
  expect_eq(env, "port 3 B after the reset", 0, count.b_count[3]);
  for (int p = 0; p < 4; p++) begin
    foreach (count.r_ids[p][i]) begin
      if (count.r_ids[p][i] < 40) begin
        env.error($sformatf("port %0d: R beat of ID %0d after the reset, an ID used only before it", p,
                            count.r_ids[p][i]));
        break;
      end
    end
  end
  test_finish(env);
  expect_at_least(env, "R beats checked by the scoreboard", expected_r, test_sb.beats_checked);
endtask
