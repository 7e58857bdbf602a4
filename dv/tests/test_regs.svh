// =============================================================================
// test_regs.svh : register reset values and access rules
// =============================================================================

// Every listed register against its reset value
task automatic check_reset_values(cou_env env, string when);
  foreach (test_model.regs[i]) begin
    cou_ref_reg r = test_model.regs[i];
    reg_expect(env, r.addr, r.reset, {r.name, " reset value ", when});
  end
endtask

// Write a pattern to a register and read it back through its mask
task automatic check_rw(cou_env env, cou_ref_reg r, bit [31:0] value);
  reg_write(env, r.addr, value);
  reg_expect(env, r.addr, value & r.mask, $sformatf("%s after writing 0x%08h", r.name, value));
endtask

task automatic test_regs_reset_values(cou_env env);
  bit [11:0]  unlisted[$] = '{12'h01C, 12'h03C, 12'h098, 12'h0FC, 12'h134, 12'h13C, 12'h150,
                              12'h17C, 12'h190, 12'h1BC, 12'h1D0, 12'h214, 12'h27C,
                              12'h280, 12'h300, 12'h7F0, 12'hFFC};
  bit [29:0]  addr = block_address(1, 3, 0, 90, 5);
  cou_axi_txn w;
  cou_axi_txn r;
  bit [31:0]  data;
  bit         slverr;
  test_begin(env, 400000);
  env.wait_cycles(400);

  check_reset_values(env, "after power-up");

  // Unlisted addresses read 0, ignore writes and answer OKAY
  foreach (unlisted[i]) begin
    env.apb.write(unlisted[i], 32'hFFFF_FFFF, slverr);
    expect_eq(env, $sformatf("PSLVERR of a write to unlisted 0x%03h", unlisted[i]), 0, slverr);
    env.apb.read(unlisted[i], data, slverr);
    expect_eq(env, $sformatf("PSLVERR of a read of unlisted 0x%03h", unlisted[i]), 0, slverr);
    expect_eq(env, $sformatf("read of unlisted 0x%03h", unlisted[i]), 0, data);
  end

  // Read-write fields, then their reset values back. CTRL.train_start is never written here.
  foreach (test_model.regs[i]) begin
    cou_ref_reg reg_entry = test_model.regs[i];
    if (reg_entry.kind != REG_RW) continue;
    check_rw(env, reg_entry, $urandom & ~32'h100);
    check_rw(env, reg_entry, 32'h5555_AAAA);
    check_rw(env, reg_entry, 32'hAAAA_5455);
    check_rw(env, reg_entry, reg_entry.mask);
    check_rw(env, reg_entry, reg_entry.reset);
  end

  // Read-only registers ignore writes
  foreach (test_model.regs[i]) begin
    cou_ref_reg reg_entry = test_model.regs[i];
    if (reg_entry.kind != REG_RO) continue;
    env.apb.write(reg_entry.addr, 32'hA5A5_5A5A, slverr);
    reg_expect(env, reg_entry.addr, reg_entry.reset, {reg_entry.name, " after a write"});
  end

  // PHY_CTL sends one update to the PHY and reads 0
  reg_write(env, cou_ref_model::REG_PHY_CTL, {8'h00, 8'd40, 5'd0, 7'd5, 1'b1, 3'd2});
  env.wait_cycles(20);
  expect_eq(env, "read probe tap of pc 1 DQ 5 after a PHY_CTL write", 40, env.phy[1].rd_probe[5]);
  reg_expect(env, cou_ref_model::REG_PHY_CTL, 32'h0, "PHY_CTL read");
  reg_write(env, cou_ref_model::REG_PHY_CTL, {8'h00, 8'd32, 5'd0, 7'd5, 1'b1, 3'd2});

  // Port counters count and clear on any write
  for (int p = 0; p < 4; p++) begin
    w = new_write(6'd1, addr + 30'(p * 128), 1);
    r = new_read(6'd1, addr + 30'(p * 128), 0);
    env.port[p].submit(w);
    env.port[p].wait_done(w);
    env.port[p].submit(r);
    env.port[p].wait_done(r);
    env.wait_cycles(20);
    reg_expect(env, test_model.port_counter(p, 0), 1, $sformatf("PORT_RD_BEATS%0d", p));
    reg_expect(env, test_model.port_counter(p, 1), 2, $sformatf("PORT_WR_BEATS%0d", p));
    reg_expect(env, test_model.port_counter(p, 2), 1, $sformatf("PORT_RD_BURSTS%0d", p));
    reg_expect(env, test_model.port_counter(p, 3), 32'(r.done_cycle - r.accept_cycle),
               $sformatf("PORT_RD_LAT_SUM%0d (AR accepted to first R beat)", p));
    reg_expect(env, test_model.port_counter(p, 4), 32'(r.done_cycle - r.accept_cycle),
               $sformatf("PORT_RD_LAT_MAX%0d", p));
    for (int k = 0; k < 5; k++) begin
      reg_write(env, test_model.port_counter(p, k), 32'h1234);
      reg_expect(env, test_model.port_counter(p, k), 0, $sformatf("port %0d counter %0d after a write", p, k));
    end
  end

  // Corrected error: log, count and W1C interrupt status
  begin
    bit [575:0] pattern = '0;
    pattern[72 * 2 + 5] = 1'b1;
    w = new_write(6'd2, addr, 0);
    env.port[0].submit(w);
    env.port[0].wait_done(w);
    wait_device_block(env, addr);
    env.dram[1].flip_bits(cou_ref_model::addr_bank(addr), cou_ref_model::addr_row(addr),
                          cou_ref_model::addr_col(addr), '{72 * 2 + 5});
    if (!test_sb.add_error(addr, pattern)) env.error("block not quiet for error injection");
    r = new_read(6'd2, addr, 0);
    env.port[0].submit(r);
    env.port[0].wait_done(r);
    env.wait_cycles(20);
    reg_expect(env, cou_ref_model::REG_IRQ_STATUS, 32'h1, "IRQ_STATUS after a corrected error");
    reg_expect(env, cou_ref_model::REG_ECC_CORR, 32'h1, "ECC_CORR_COUNT");
    reg_expect(env, cou_ref_model::REG_ECC_LOG_INFO, 32'h8000_0000 | test_model.hsiao_col[5],
               "ECC_LOG_INFO of data bit 5");
    reg_expect(env, cou_ref_model::REG_ECC_LOG_ADDR, 32'(addr + 16), "ECC_LOG_ADDR of word 2");
    expect_eq(env, "o_irq with IRQ_ENABLE 0", 0, env.sys.irq);
    reg_write(env, cou_ref_model::REG_IRQ_ENABLE, 32'h1);
    env.wait_cycles(10);
    expect_eq(env, "o_irq with ecc_corrected enabled", 1, env.sys.irq);
    reg_write(env, cou_ref_model::REG_IRQ_STATUS, 32'h0);
    reg_expect(env, cou_ref_model::REG_IRQ_STATUS, 32'h1, "IRQ_STATUS after writing 0");
    reg_write(env, cou_ref_model::REG_IRQ_STATUS, 32'h1);
    reg_expect(env, cou_ref_model::REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after writing 1");
    env.wait_cycles(10);
    expect_eq(env, "o_irq after the status was cleared", 0, env.sys.irq);
    reg_write(env, cou_ref_model::REG_ECC_LOG_INFO, 32'h8000_0000);
    reg_expect(env, cou_ref_model::REG_ECC_LOG_INFO, 32'h0, "ECC_LOG_INFO after clearing");
    reg_write(env, cou_ref_model::REG_ECC_CORR, 32'h0);
    reg_expect(env, cou_ref_model::REG_ECC_CORR, 32'h0, "ECC_CORR_COUNT after clearing");
    reg_write(env, cou_ref_model::REG_IRQ_ENABLE, 32'h0);
  end

  // A core reset returns every register to its reset value
  reg_write(env, cou_ref_model::REG_QOS_QUANTUM, 32'd17);
  reg_write(env, cou_ref_model::REG_PARTITION + 12'h4, 32'h0000_3101);
  reg_write(env, cou_ref_model::REG_TIMING + 12'h4 * 14, 32'd12);
  reg_write(env, cou_ref_model::REG_IRQ_ENABLE, 32'hF);
  env.core_reset(10);
  wait_ready(env);
  check_reset_values(env, "after a core reset");
  test_finish(env);
endtask
