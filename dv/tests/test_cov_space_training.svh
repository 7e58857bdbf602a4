// =============================================================================
// test_cov_space_training.svh : maintenance requester short of a queue entry
// =============================================================================

// =============================================================================
// train_short_of_entries
// =============================================================================
// The ports reserve 16, 16, 16 and 15 read entries of each column read queue
// and the maintenance requester none, so the maintenance requester takes a
// free entry only while the free entries exceed 63, that is only into an
// empty read queue. Training sends the two reads of each sweep point back to
// back, so the second read of every point lacks a queue entry until the first
// has left the queue. Training must still finish within its 160,000 cycles
// with every bit at the centre that the specification's rules give on the
// model's eyes. The reservations are then restored and tracking stopped.
//
// The case is counted from the admission arbiter's head class of the
// maintenance requester, as the cycles in which its head waits for space
// while STATUS.train_busy is set.
class train_space_watch;
  longint short_cycles[2];
  longint first_short[2] = '{-1, -1};
  bit     stop;

  task run(cou_env env);
    while (!stop) begin
      @(negedge env.sys.clk);
      if (env.sys.rst_n !== 1'b1 || tb_top.dut.train_busy !== 1'b1) continue;
      if (tb_top.dut.arb_req_valid[0][cou_pkg::MAINT_REQ] === 1'b1
          && tb_top.dut.u_qos.g_arb[0].u_arb.head_class[cou_pkg::MAINT_REQ] === cou_pkg::HEAD_SPACE) begin
        if (first_short[0] < 0) first_short[0] = env.cycle;
        short_cycles[0]++;
      end
      if (tb_top.dut.arb_req_valid[1][cou_pkg::MAINT_REQ] === 1'b1
          && tb_top.dut.u_qos.g_arb[1].u_arb.head_class[cou_pkg::MAINT_REQ] === cou_pkg::HEAD_SPACE) begin
        if (first_short[1] < 0) first_short[1] = env.cycle;
        short_cycles[1]++;
      end
    end
  endtask
endclass

task automatic test_train_short_of_entries(cou_env env);
  localparam bit [31:0] PORT_RESERVE[4] = '{32'h0410, 32'h0410, 32'h0410, 32'h040F};
  localparam bit [31:0] RESET_PORT      = 32'h0408;
  localparam bit [31:0] RESET_MAINT     = 32'h0404;
  train_space_watch watch = new();
  bit               ok;
  longint           cycles;
  test_begin(env, 4 * TRAIN_MAX_CYCLES);
  env.set_progress_timeout(2 * TRAIN_MAX_CYCLES);
  train_random_board(env);
  for (int p = 0; p < 4; p++) begin
    reg_write(env, cou_ref_model::REG_QOS_RESERVE + 12'(4 * p), PORT_RESERVE[p]);
  end
  reg_write(env, cou_ref_model::REG_QOS_RESERVE + 12'(4 * MAINT_REQ), 32'h0);
  fork
    watch.run(env);
  join_none

  train_run(env, 2 * TRAIN_MAX_CYCLES, ok, cycles);
  watch.stop = 1;
  $display("TRAIN_SHORT_OF_ENTRIES training took %0d cycles (limit %0d); maintenance head short of a queue entry while training ran: PC0 %0d cycles from cycle %0d, PC1 %0d cycles from cycle %0d",
           cycles, TRAIN_MAX_CYCLES, watch.short_cycles[0], watch.first_short[0], watch.short_cycles[1],
           watch.first_short[1]);
  if (!ok) return;
  if (cycles > TRAIN_MAX_CYCLES + TRAIN_POLL_CYCLES) begin
    env.error($sformatf("training took %0d cycles, more than %0d", cycles, TRAIN_MAX_CYCLES));
  end
  for (int pc = 0; pc < 2; pc++) begin
    expect_at_least(env, $sformatf("PC%0d cycles with the maintenance head short of a queue entry while training ran (c_space_during_training)",
                                   pc), 1, watch.short_cycles[pc]);
  end
  train_check_centers(env, "train_short_of_entries");
  train_check_results(env);

  for (int p = 0; p < 4; p++) reg_write(env, cou_ref_model::REG_QOS_RESERVE + 12'(4 * p), RESET_PORT);
  reg_write(env, cou_ref_model::REG_QOS_RESERVE + 12'(4 * MAINT_REQ), RESET_MAINT);
  train_finish(env);
endtask
