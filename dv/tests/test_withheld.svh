// =============================================================================
// test_withheld.svh : one port withholds its W data
// =============================================================================

task automatic test_withheld_w(cou_env env);
  localparam int HOLD = 6000;
  cou_axi_txn    held[$];
  cou_axi_txn    row_write;
  cou_axi_txn    row_read;
  longint        start;
  test_begin(env, 400000);

  // Port 0 sends AWs to PC0 and holds every W beat back
  env.port[0].w_delay = HOLD;
  for (int i = 0; i < 40; i++) begin
    held.push_back(new_write(6'(i % 4), block_address(0, i % 8, 0, 120, i % 32), 0));
  end
  held.push_back(new_write(6'd5, block_address(0, 1, 0, 121, 0), 63, 6, 2'b01, 1));
  held.push_back(new_write(6'd6, block_address(0, 2, 0, 121, 0), 63, 6, 2'b01, 1));
  start = env.cycle;
  foreach (held[i]) env.port[0].submit(held[i]);
  env.wait_cycles(200);

  // Port 1 writes a row to PC0 and reads it back while port 0 holds
  row_write = new_write(6'd1, block_address(0, 5, 0, 122, 0), 63, 6, 2'b01, 1);
  env.port[1].submit(row_write);
  env.port[1].wait_done(row_write);
  row_read = new_read(6'd1, block_address(0, 5, 0, 122, 0), 63, 6, 2'b01, 1);
  env.port[2].submit(row_read);
  env.port[2].wait_done(row_read);
  env.info($sformatf("port 1 row write done %0d cycles after port 0 began to hold W, read back at %0d",
                     row_write.done_cycle - start, row_read.done_cycle - start));
  if (row_read.done_cycle - start >= HOLD) begin
    env.error($sformatf("port 1 row write and read-back: expected to finish while port 0 holds its W data (%0d cycles), finished at %0d",
                        HOLD, row_read.done_cycle - start));
  end
  foreach (held[i]) begin
    if (held[i].done) env.error($sformatf("port 0 write %0d completed without its W data", i));
  end
  test_finish(env);
  expect_eq(env, "R beats checked by the scoreboard", 64, test_sb.beats_checked);
  expect_eq(env, "write bursts answered", 43, test_sb.bursts_written);
endtask
