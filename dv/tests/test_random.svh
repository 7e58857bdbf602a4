// =============================================================================
// test_random.svh : random column traffic and backpressure
// =============================================================================

// Submit bursts on every port, keeping a few in flight on each
task automatic drive_traffic(cou_env env, test_traffic gen, int per_port, int max_busy);
  int sent[4] = '{0, 0, 0, 0};
  int left    = 4 * per_port;
  while (left > 0) begin
    for (int p = 0; p < 4; p++) begin
      if (sent[p] < per_port && env.port[p].busy() < max_busy) begin
        env.port[p].submit(gen.next());
        sent[p]++;
        left--;
      end
    end
    env.wait_cycles(1);
  end
endtask

// =============================================================================
// column_random
// =============================================================================
task automatic test_column_random(cou_env env);
  test_traffic gen;
  int          per_port = 200;
  void'($value$plusargs("BURSTS=%d", per_port));
  test_begin(env, 600000);

  for (int p = 0; p < 4; p++) random_knobs(env, p, 30, 40);
  gen = new(12);
  drive_traffic(env, gen, per_port, 8);
  test_finish(env);

  // Every block touched is read once more when quiet
  for (int i = 0; i < gen.hot.size(); i++) begin
    env.port[i % 4].submit(new_read(6'd7, gen.hot[i], 0));
  end
  test_finish(env);
  expect_eq(env, "bursts answered", 4 * per_port + gen.hot.size(),
            test_sb.bursts_read + test_sb.bursts_written);
endtask

// =============================================================================
// backpressure
// =============================================================================
task automatic test_backpressure(cou_env env);
  test_traffic gen;
  test_begin(env, 600000);
  gen = new(8);

  fork
    drive_traffic(env, gen, 150, 16);
    begin
      // Long full stalls of R and B, then sparse ready
      env.wait_cycles(300);
      for (int p = 0; p < 4; p++) begin
        env.port[p].r_ready_pct = 0;
        env.port[p].b_ready_pct = 0;
      end
      env.wait_cycles(3000);
      for (int p = 0; p < 4; p++) begin
        env.port[p].r_ready_pct = 5;
        env.port[p].b_ready_pct = 5;
      end
      env.wait_cycles(4000);
      for (int p = 0; p < 4; p++) begin
        env.port[p].r_ready_pct = 0;
        env.port[p].b_ready_pct = 100;
      end
      env.wait_cycles(2000);
      for (int p = 0; p < 4; p++) begin
        env.port[p].r_ready_pct = 100;
        env.port[p].b_ready_pct = 0;
      end
      env.wait_cycles(2000);
      for (int p = 0; p < 4; p++) random_knobs(env, p, 20, 10);
    end
  join
  test_finish(env);
  expect_eq(env, "bursts answered", 600, test_sb.bursts_read + test_sb.bursts_written);
endtask
