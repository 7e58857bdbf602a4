// =============================================================================
// test_ecc.svh : SECDED correction, detection, logging and poisoning
// =============================================================================

// Flip stored bits of one block in the device and in the model
task automatic inject_stored(cou_env env, bit [29:0] addr, int bits[$]);
  bit [575:0] pattern = '0;
  foreach (bits[i]) pattern[bits[i]] ^= 1'b1;
  wait_device_block(env, addr);
  env.dram[cou_ref_model::addr_pc(addr)].flip_bits(cou_ref_model::addr_bank(addr),
                                                  cou_ref_model::addr_row(addr),
                                                  cou_ref_model::addr_col(addr), bits);
  if (!test_sb.add_error(addr, pattern)) begin
    env.error($sformatf("block 0x%08h not quiet for error injection", addr));
  end
endtask

task automatic write_block(cou_env env, int port, bit [29:0] addr);
  cou_axi_txn w = new_write(6'd1, addr, 0);
  env.port[port].submit(w);
  env.port[port].wait_done(w);
endtask

task automatic read_block(cou_env env, int port, bit [29:0] addr, output cou_axi_txn r);
  r = new_read(6'd2, addr, 0);
  env.port[port].submit(r);
  env.port[port].wait_done(r);
endtask

// =============================================================================
// ecc_inject
// =============================================================================
task automatic test_ecc_inject(cou_env env);
  cou_axi_txn r;
  bit [29:0]  addr;
  int         corrected = 0;
  int         bit_a;
  int         bit_b;
  int         word;
  test_begin(env, 400000);

  // Single-bit errors in data and check bits are corrected
  for (int i = 0; i < 12; i++) begin
    addr = block_address(i % 2, i % 8, 0, 100, i);
    word = $urandom_range(7);
    bit_a = 72 * word + ((i < 8) ? $urandom_range(63) : 64 + $urandom_range(7));
    write_block(env, i % 4, addr);
    inject_stored(env, addr, '{bit_a});
    read_block(env, i % 4, addr, r);
    corrected++;
    if (i == 0) begin
      bit [7:0] syn = (bit_a % 72 < 64) ? test_model.hsiao_col[bit_a % 72] : 8'(1 << (bit_a % 72 - 64));
      env.wait_cycles(20);
      reg_expect(env, cou_ref_model::REG_ECC_LOG_INFO, 32'h8000_0000 | syn,
                 $sformatf("ECC_LOG_INFO of stored bit %0d", bit_a));
      reg_expect(env, cou_ref_model::REG_ECC_LOG_ADDR, 32'(addr + 8 * word),
                 "ECC_LOG_ADDR of the first corrected word");
    end
  end
  env.wait_cycles(20);
  reg_expect(env, cou_ref_model::REG_ECC_CORR, corrected, "ECC_CORR_COUNT");
  reg_expect(env, cou_ref_model::REG_ECC_UNCORR, 0, "ECC_UNCORR_COUNT");
  reg_expect(env, cou_ref_model::REG_IRQ_STATUS, 32'h1, "IRQ_STATUS after corrected errors");

  // Double-bit error: SLVERR with the data as read, logged with the interrupt
  reg_write(env, cou_ref_model::REG_ECC_LOG_INFO, 32'h8000_0000);
  reg_write(env, cou_ref_model::REG_IRQ_STATUS, 32'hF);
  reg_write(env, cou_ref_model::REG_IRQ_ENABLE, 32'h2);
  addr  = block_address(1, 6, 1, 101, 9);
  word  = 5;
  bit_a = 72 * word + 3;
  bit_b = 72 * word + 40;
  write_block(env, 2, addr);
  inject_stored(env, addr, '{bit_a, bit_b});
  read_block(env, 2, addr, r);
  env.wait_cycles(20);
  expect_eq(env, "RRESP of a double-bit error", 2, (r.resp.size() > 0) ? r.resp[0] : 0);
  reg_expect(env, cou_ref_model::REG_ECC_UNCORR, 1, "ECC_UNCORR_COUNT");
  reg_expect(env, cou_ref_model::REG_ECC_LOG_INFO,
             32'h8000_0100 | (test_model.hsiao_col[3] ^ test_model.hsiao_col[40]),
             "ECC_LOG_INFO of a double-bit error");
  reg_expect(env, cou_ref_model::REG_ECC_LOG_ADDR, 32'(addr + 8 * word), "ECC_LOG_ADDR of the double-bit error");
  reg_expect(env, cou_ref_model::REG_IRQ_STATUS, 32'h2, "IRQ_STATUS after the double-bit error");
  expect_eq(env, "o_irq with ecc_uncorrected enabled", 1, env.sys.irq);
  reg_write(env, cou_ref_model::REG_IRQ_STATUS, 32'h2);
  env.wait_cycles(10);
  expect_eq(env, "o_irq after clearing", 0, env.sys.irq);

  // ECC disabled: returned as read, no count
  reg_write(env, cou_ref_model::REG_CTRL, 32'h2);
  read_block(env, 2, addr, r);
  env.wait_cycles(20);
  reg_expect(env, cou_ref_model::REG_ECC_UNCORR, 1, "ECC_UNCORR_COUNT with ECC off");
  reg_write(env, cou_ref_model::REG_CTRL, 32'h3);

  // A full overwrite clears the error
  write_block(env, 2, addr);
  read_block(env, 2, addr, r);
  test_finish(env);
  expect_eq(env, "R beats checked by the scoreboard", 15, test_sb.beats_checked);
endtask

// =============================================================================
// poison
// =============================================================================
task automatic test_poison(cou_env env);
  int rounds = 24;
  test_begin(env, 600000);
  for (int i = 0; i < rounds; i++) begin
    bit [29:0]    addr = block_address(i % 2, (i / 2) % 8, i % 3 == 0, 110 + i / 16, i % 32);
    int           word = $urandom_range(7);
    int           bits[$];
    bit [575:0]   pattern = '0;
    cou_axi_txn   w;
    cou_axi_txn   part;
    cou_axi_txn   r;
    cou_ref_value old_value;
    cou_ref_value new_value;
    bit [63:0]    strb = '0;

    // Random full data, then a partial write whose merge read sees a double error
    write_block(env, i % 4, addr);
    bits.push_back(72 * word + 32 + $urandom_range(15));
    bits.push_back(72 * word + 48 + $urandom_range(15));
    foreach (bits[k]) pattern[bits[k]] = 1'b1;
    env.phy[cou_ref_model::addr_pc(addr)].inject_read_error(cou_ref_model::addr_bank(addr),
                                                             cou_ref_model::addr_row(addr),
                                                             cou_ref_model::addr_col(addr), bits);
    void'(test_sb.expected_block(addr, old_value));
    strb[8*word +: 4] = 4'hF;
    part = new_write(6'd3, addr, 0);
    part.strb[0] = strb;
    env.port[i % 4].submit(part);
    env.port[i % 4].wait_done(part);

    // The merged word is stored poisoned, once the write has drained
    old_value.error = pattern;
    new_value = test_model.apply_write(addr >> 6, old_value, strb, part.data[0]);
    if (!test_sb.set_value(addr, new_value)) env.error("block not quiet after the partial write");
    wait_device_block(env, addr);
    read_block(env, (i + 1) % 4, addr, r);
    if (r.resp.size() == 0 || r.resp[0] != 2'b10) begin
      env.error($sformatf("round %0d: read of poisoned word %0d of 0x%08h: expected SLVERR, seen %0d",
                          i, word, addr, (r.resp.size() > 0) ? r.resp[0] : 0));
    end
  end
  env.wait_cycles(20);
  // One uncorrectable count for each merge read and each later read
  reg_expect(env, cou_ref_model::REG_ECC_UNCORR, 2 * rounds, "ECC_UNCORR_COUNT");
  reg_expect(env, cou_ref_model::REG_IRQ_STATUS, 32'h2, "IRQ_STATUS");
  test_finish(env);
  expect_eq(env, "R beats checked by the scoreboard", rounds, test_sb.beats_checked);
endtask
