// =============================================================================
// test_firewall.svh : partitions, maintenance region and illegal bursts
// =============================================================================

// Write then read one burst, expecting SLVERR or OKAY on both
task automatic firewall_case(cou_env env, int port, bit [29:0] addr, int len, int size,
                             bit [1:0] burst, bit user, bit outside, string label,
                             test_cmd_watch watch);
  cou_axi_txn w = new_write(6'd5, addr, len, size, burst, user);
  cou_axi_txn r = new_read(6'd6, addr, len, size, burst, user);
  bit [1:0]   expected = outside ? 2'b10 : 2'b00;
  for (int i = 0; i <= len; i++) begin
    bit [29:0] a = cou_ref_model::beat_address(addr, len, size, burst, i);
    if (outside) watch.add(a[12], cou_ref_model::addr_bank(a), cou_ref_model::addr_row(a));
    else watch.add_control(a[12], cou_ref_model::addr_bank(a), cou_ref_model::addr_row(a));
  end
  env.port[port].submit(w);
  env.port[port].wait_done(w);
  env.port[port].submit(r);
  env.port[port].wait_done(r);
  if (w.bresp != expected) begin
    env.error($sformatf("%s: write BRESP expected %0d, seen %0d", label, expected, w.bresp));
  end
  foreach (r.resp[i]) begin
    if (r.resp[i] != expected) begin
      env.error($sformatf("%s: read beat %0d RRESP expected %0d, seen %0d", label, i, expected,
                          r.resp[i]));
    end
  end
  expect_eq(env, {label, ": read beats"}, len + 1, r.resp.size());
endtask

task automatic test_firewall(cou_env env);
  test_cmd_watch watch;
  bit [31:0]     value;
  test_begin(env, 400000);
  watch = new(env);
  fork
    watch.run();
  join_none

  // Port 1: pseudo-channel 0 only, banks 2 to 9. Port 2: pseudo-channel 1 only.
  reg_write(env, cou_ref_model::REG_PARTITION + 12'h4, cou_ref_model::partition_word(2'b01, 2, 9));
  reg_write(env, cou_ref_model::REG_PARTITION + 12'h8, cou_ref_model::partition_word(2'b10, 0, 15));
  reg_expect(env, cou_ref_model::REG_PARTITION + 12'h4, 32'h0000_9201, "PARTITION1");

  // Bank edges: bank = {addr[15], addr[6], addr[14:13]}
  firewall_case(env, 1, cou_ref_model::dram_addr(0, 4'd1, 14'd200, 5'd1), 0, 6, 2'b01, 0, 1,
                "port 1 bank 1 below bank_lo", watch);
  firewall_case(env, 1, cou_ref_model::dram_addr(0, 4'd2, 14'd100, 5'd1), 0, 6, 2'b01, 0, 0,
                "port 1 bank 2 at bank_lo", watch);
  firewall_case(env, 1, cou_ref_model::dram_addr(0, 4'd9, 14'd100, 5'd2), 0, 6, 2'b01, 0, 0,
                "port 1 bank 9 at bank_hi", watch);
  firewall_case(env, 1, cou_ref_model::dram_addr(0, 4'd10, 14'd201, 5'd2), 0, 6, 2'b01, 0, 1,
                "port 1 bank 10 above bank_hi", watch);
  firewall_case(env, 1, cou_ref_model::dram_addr(1, 4'd5, 14'd202, 5'd3), 0, 6, 2'b01, 0, 1,
                "port 1 pseudo-channel 1 outside pc_mask", watch);
  firewall_case(env, 2, cou_ref_model::dram_addr(0, 4'd5, 14'd203, 5'd3), 3, 6, 2'b01, 0, 1,
                "port 2 pseudo-channel 0 outside pc_mask", watch);
  firewall_case(env, 2, cou_ref_model::dram_addr(1, 4'd5, 14'd100, 5'd3), 3, 6, 2'b01, 0, 0,
                "port 2 pseudo-channel 1 inside", watch);

  // Row access with bank B of its VBA outside (VBA 4 pairs banks 8 and 12)
  firewall_case(env, 1, block_address(0, 4, 0, 204, 0), 63, 6, 2'b01, 1, 1,
                "port 1 row read of VBA 4 with bank 12 outside", watch);
  firewall_case(env, 1, block_address(0, 2, 0, 101, 0), 63, 6, 2'b01, 1, 0,
                "port 1 row of VBA 2 inside", watch);

  // Later beats leave the partition: bank 8 then bank 12
  firewall_case(env, 1, block_address(0, 4, 0, 205, 6), 3, 6, 2'b01, 0, 1,
                "port 1 burst from bank 8 into bank 12", watch);
  firewall_case(env, 1, block_address(0, 4, 0, 206, 6) + 30'h20, 2, 5, 2'b01, 0, 1,
                "port 1 narrow burst from bank 8 into bank 12", watch);

  // Maintenance region, on a port with the whole channel
  firewall_case(env, 0, 30'h3FFF_E000, 0, 6, 2'b01, 0, 1, "maintenance region PC0", watch);
  firewall_case(env, 0, 30'h3FFF_F040, 1, 6, 2'b01, 0, 1, "maintenance region PC1", watch);
  firewall_case(env, 3, 30'h3FFF_F000, 63, 6, 2'b01, 1, 1, "maintenance region row", watch);

  // Illegal bursts
  firewall_case(env, 0, block_address(0, 3, 1, 207, 31), 1, 6, 2'b01, 0, 1,
                "INCR crossing 4 KB", watch);
  firewall_case(env, 0, block_address(1, 3, 1, 208, 31) + 30'h3E, 3, 2, 2'b01, 0, 1,
                "narrow INCR crossing 4 KB", watch);
  firewall_case(env, 3, block_address(0, 6, 0, 209, 4), 2, 6, 2'b10, 0, 1, "WRAP of 3 beats",
                watch);
  firewall_case(env, 3, block_address(1, 6, 0, 210, 4), 4, 4, 2'b10, 0, 1, "WRAP of 5 beats",
                watch);
  firewall_case(env, 3, block_address(1, 6, 1, 211, 4) + 30'h2, 3, 2, 2'b10, 0, 1,
                "WRAP from an unaligned start", watch);
  firewall_case(env, 0, block_address(0, 1, 1, 212, 9), 16, 6, 2'b00, 0, 1, "FIXED of 17 beats",
                watch);

  // Port 0 still reaches what port 1 may not
  firewall_case(env, 0, cou_ref_model::dram_addr(1, 4'd14, 14'd102, 5'd4), 0, 6, 2'b01, 0, 0,
                "port 0 bank 14 pseudo-channel 1 inside", watch);

  test_finish(env);
  expect_at_least(env, "commands seen to the rows of accepted accesses", 5, watch.control_hits);
  if (watch.hits != 0) begin
    env.error($sformatf("commands reached the PHY for refused accesses: expected 0, seen %0d, first %s",
                        watch.hits, watch.first_hit));
  end
  foreach (watch.rows[i]) begin
    for (int col = 0; col < 32; col++) begin
      bit [575:0] seen = env.dram[watch.rows[i][18]].peek(watch.rows[i][17:14], watch.rows[i][13:0],
                                                         5'(col));
      if (seen != '0) begin
        env.error($sformatf("refused write changed pc %0d bank %0d row %0d col %0d: expected zero, seen %h",
                            watch.rows[i][18], watch.rows[i][17:14], watch.rows[i][13:0], col, seen));
      end
    end
  end
  expect_at_least(env, "SLVERR reads seen by the scoreboard", 16, test_sb.slverr_reads);
  expect_at_least(env, "SLVERR writes seen by the scoreboard", 16, test_sb.slverr_writes);
endtask
