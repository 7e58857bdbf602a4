// =============================================================================
// test_train_token.svh : aged-row token across a training run
// =============================================================================

// =============================================================================
// train_token_drop
// =============================================================================
// Port 3 holds RREADY low and fills its PC0 return space with two RD_row,
// then queues RD_row E on VBA 2, which is admitted and parked. Ports 0 and 2
// keep the column queue of PC0 full of 64-byte reads to rows of VBA 1, so
// port 1's RD_row X on VBA 1 cannot start and takes the aged-row token once
// it reaches ROW_AGE. train_start is written while the held reads drain.
// Port 3 is released during training, so E can reserve and ages past
// ROW_AGE there. When training ends the token is free, because its holder
// drops it at train_start, and it goes to E as the earliest admitted aged
// row; E is also promoted by port 3's 64-byte read of its ID. E's sequence
// must therefore start before X's. A holder that kept the token through
// training would start X first.
//
// Admissions are not seen at the ports, so each is shown by a 64-byte read
// of the same ID on PC1 that is admitted only after it in ID order: Y3
// after E and Y after X. The RD of Y on PC1 bounds X's admission, so the
// token is X's by ROW_AGE cycles after it.

class train_token_flood;
  int       port;
  int       row_base;
  int       rows;
  int       depth = 40;
  bit       stop;
  bit [5:0] next_id;
  longint   bursts;

  function new(int port, int row_base, int rows);
    this.port     = port;
    this.row_base = row_base;
    this.rows     = rows;
  endfunction

  task run(cou_env env, int vba);
    stop = 0;
    while (!stop) begin
      while (env.port[port].busy() < depth) begin
        bit [29:0] addr = block_address(0, vba, 1'($urandom_range(1)), row_base + $urandom_range(rows - 1),
                                        $urandom_range(31));
        env.port[port].submit(new_read(next_id, addr, 0));
        next_id = 6'((next_id + 1) % 8);
        bursts++;
      end
      env.wait_cycles(1);
    end
  endtask
endclass

// ACT A cycle of the RD_row sequence of a block on PC0, or -1
function automatic longint train_token_act_a(cou_env env, bit [29:0] base);
  cou_cmd_monitor m = env.dram[0].mon;
  foreach (m.seqs[i]) begin
    if (!m.seqs[i].write && m.seqs[i].vba == int'(base[15:13]) && m.seqs[i].row == int'(base[29:16])) begin
      return m.seqs[i].act_a / 2;
    end
  end
  return -1;
endfunction

// First RD or RDA to (pc, bank, col) in the command log at or after a cycle, or -1
function automatic longint train_token_rd(ext_cmd_log log, bit [29:0] addr, longint after);
  int bank = int'({addr[15], addr[6], addr[14:13]});
  foreach (log.cmds[i]) begin
    ext_cmd c = log.cmds[i];
    if (c.cycle < after || c.pc != int'(addr[12]) || c.bank != bank || c.col != int'(addr[11:7])) continue;
    if (c.kind inside {CMD_RD, CMD_RDA}) return c.cycle;
  end
  return -1;
endfunction

task automatic train_token_wait_rd(cou_env env, ext_cmd_log log, bit [29:0] addr, longint after,
                                   longint limit, output longint cycle);
  longint start = env.cycle;
  do begin
    env.wait_cycles(1);
    cycle = train_token_rd(log, addr, after);
  end while (cycle < 0 && env.cycle - start < limit);
endtask

task automatic test_train_token_drop(cou_env env);
  localparam int     ROW_BASE  = 2300;
  localparam int     FLOOD_ROW = 2400;
  localparam int     FLOOD_ROWS = 32;
  localparam int     STALLED   = 3;
  localparam int     HOLDER    = 1;
  localparam int     VBA_X     = 1;
  localparam int     VBA_E     = 2;
  localparam int     ROW_AGE   = 1000;
  localparam longint MARGIN    = 64;
  localparam longint WITNESS   = 4000;
  train_token_flood floods[2];
  ext_cmd_log       log;
  cou_axi_txn       fill[2];
  cou_axi_txn       row_e;
  cou_axi_txn       row_x;
  cou_axi_txn       witness_e;
  cou_axi_txn       witness_x;
  cou_axi_txn       promoter;
  longint           seen_e;
  longint           seen_x;
  longint           train_write;
  longint           first_mrs = -1;
  longint           training_end = -1;
  longint           act_x;
  longint           act_e;
  longint           first_act;
  longint           train_cycles;
  int               flood_reads = 0;
  int               refreshed = 0;
  bit               train_ok;
  bit               ok;
  test_begin(env, 6 * TRAIN_MAX_CYCLES);
  env.set_progress_timeout(2 * TRAIN_MAX_CYCLES);
  train_mild_board(env);
  wait_ready(env);
  reg_write(env, cou_ref_model::REG_ROW_AGE, ROW_AGE);
  log = new(env);
  fork
    log.run();
  join_none
  ext_preload_row(env, 0, VBA_E, ROW_BASE);
  ext_preload_row(env, 0, VBA_X, ROW_BASE + 8);
  for (int i = 0; i < 2; i++) ext_preload_row(env, 0, 3 + i, ROW_BASE + 2 + i);
  for (int r = 0; r < FLOOD_ROWS; r++) ext_preload_row(env, 0, VBA_X, FLOOD_ROW + r);

  // Column reads that keep VBA 1 of PC0 pending
  for (int i = 0; i < 2; i++) begin
    automatic int f = i;
    floods[f] = new(2 * f, FLOOD_ROW, FLOOD_ROWS);
    fork
      floods[f].run(env, VBA_X);
    join_none
  end

  // Port 3 fills its PC0 return space on VBAs 3 and 4
  env.port[STALLED].r_ready_pct = 0;
  for (int i = 0; i < 2; i++) begin
    fill[i] = row_read(6'(i), block_address(0, 3 + i, 0, ROW_BASE + 2 + i, 0));
    env.port[STALLED].submit(fill[i]);
  end
  for (int i = 0; i < 2; i++) begin
    longint start = env.cycle;
    while (train_token_act_a(env, fill[i].addr) < 0 && env.cycle - start < 20000) env.wait_cycles(1);
    if (train_token_act_a(env, fill[i].addr) < 0) env.error($sformatf("port 3's RD_row %0d never started", i));
  end

  // E, parked, and the reads of its ID: Y3 on PC1 and the promoter on PC0
  row_e     = row_read(6'd2, block_address(0, VBA_E, 0, ROW_BASE, 0));
  witness_e = new_read(6'd2, block_address(1, 5, 0, ROW_BASE, 3), 0);
  promoter  = new_read(6'd2, block_address(0, 5, 0, ROW_BASE, 9), 0);
  void'(ext_preload(env, witness_e.addr));
  void'(ext_preload(env, promoter.addr));
  env.port[STALLED].submit(row_e);
  env.port[STALLED].submit(witness_e);
  env.port[STALLED].submit(promoter);
  train_token_wait_rd(env, log, witness_e.addr, env.cycle, WITNESS, seen_e);
  if (seen_e < 0) env.error($sformatf("port 3's 64-byte read on PC1 behind E in ID order not issued within %0d cycles",
                                      WITNESS));

  // X behind the flood, and Y behind X
  row_x     = row_read(6'd4, block_address(0, VBA_X, 0, ROW_BASE + 8, 0));
  witness_x = new_read(6'd4, block_address(1, 6, 0, ROW_BASE, 5), 0);
  void'(ext_preload(env, witness_x.addr));
  env.port[HOLDER].submit(row_x);
  env.port[HOLDER].submit(witness_x);
  train_token_wait_rd(env, log, witness_x.addr, env.cycle, WITNESS, seen_x);
  if (seen_x < 0) begin
    env.error($sformatf("port 1's 64-byte read on PC1 behind X in ID order not issued within %0d cycles", WITNESS));
    seen_x = env.cycle;
  end
  while (env.cycle < seen_x + ROW_AGE + MARGIN) env.wait_cycles(1);
  if (train_token_act_a(env, row_x.addr) >= 0 || train_token_act_a(env, row_e.addr) >= 0) begin
    env.error("a RD_row of the case started before train_start, so the case was not reached");
  end
  expect_eq(env, "R beats of port 3 while RREADY is low, before training", 0, env.port[STALLED].r_beats);

  // Training with X holding the token; port 3 released once training runs
  foreach (floods[i]) floods[i].stop = 1;
  train_write = env.cycle;
  fork
    begin
      while (first_mrs < 0) begin
        @(negedge env.sys.clk);
        for (int ph = 0; ph < 2; ph++) begin
          if (env.phy[0].vif.cmd_valid[ph] === 1'b1 && env.phy[0].vif.cmd_kind[ph] == CMD_MRS) first_mrs = env.cycle;
        end
      end
      env.port[STALLED].r_ready_pct = 100;
    end
  join_none
  train_run(env, 2 * TRAIN_MAX_CYCLES, train_ok, train_cycles);
  foreach (log.cmds[i]) begin
    if (log.cmds[i].pc == 1 && log.cmds[i].kind == CMD_MRS) training_end = log.cmds[i].cycle;
  end
  if (training_end < 0) env.error("training ended without an MRS on PC1");

  // Order of the two sequences after training
  ext_wait_done(env, row_e, 20000, ok);
  if (!ok) env.error("E not done within 20000 cycles of init_done");
  ext_wait_done(env, row_x, 20000, ok);
  if (!ok) env.error("X not done within 20000 cycles of init_done");
  act_x = train_token_act_a(env, row_x.addr);
  act_e = train_token_act_a(env, row_e.addr);
  first_act = (act_x < act_e) ? act_x : act_e;
  foreach (log.cmds[i]) begin
    ext_cmd c = log.cmds[i];
    if (c.pc == 0 && c.cycle > training_end && c.cycle < act_x && c.kind inside {CMD_RD, CMD_RDA} &&
        c.bank inside {VBA_X, VBA_X + 4}) begin
      flood_reads++;
    end
  end
  foreach (env.dram[0].mon.ref_time[i]) begin
    longint t = env.dram[0].mon.ref_time[i] / 2;
    int     b = env.dram[0].mon.ref_bank[i];
    int     v = {b[3], b[1:0]};
    if ((v == VBA_X || v == VBA_E) && t >= training_end - 200 && t <= first_act) refreshed++;
  end
  $display("TRAIN_TOKEN_DROP Y on PC1 at cycle %0d, train_start written at %0d (+%0d), first MRS on PC0 +%0d, last MRS on PC1 +%0d, training %0d cycles",
           seen_x, train_write, train_write - seen_x, first_mrs - train_write, training_end - train_write,
           train_cycles);
  $display("TRAIN_TOKEN_DROP after training: ACT A of E (VBA %0d) at +%0d and of X (VBA %0d) at +%0d from the last MRS on PC1, %0d client RD to X's VBA before X's ACT A, %0d REFPB of either VBA about the choice",
           VBA_E, act_e - training_end, VBA_X, act_x - training_end, flood_reads, refreshed);
  if (act_x < 0 || act_e < 0) begin
    env.error("no RD_row sequence seen at the PHY for E or X");
  end else begin
    if (first_act <= training_end) begin
      env.error($sformatf("a RD_row of the case started at cycle %0d, before the last MRS of training at %0d", first_act,
                          training_end));
    end
    if (refreshed != 0) begin
      env.error($sformatf("%0d REFPB of VBA %0d or %0d about the first choice after training, so the order is not decided by the token",
                          refreshed, VBA_X, VBA_E));
    end
    if (act_x < act_e) begin
      env.error($sformatf("first RD_row after training: expected E on VBA %0d, which takes the free token, seen X on VBA %0d (ACT A at +%0d against +%0d), as if X had kept the token through training",
                          VBA_E, VBA_X, act_x - training_end, act_e - training_end));
    end
  end

  ext_wait_idle(env, 40000, ok);
  if (!ok) env.error("bursts not done within 40000 cycles of training");
  test_finish(env);
  expect_eq(env, "port 3 R beats against read beats requested", 128 + 64 + 2, env.port[STALLED].r_beats);
endtask
