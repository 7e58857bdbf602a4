// =============================================================================
// tb_datapath_checks.svh : monitors of the write, read and in-flight outputs
// =============================================================================

  // ===========================================================================
  // Monitors
  // ===========================================================================
  task automatic check_reads();
    int outputs;
    outputs = int'(rb_valid) + int'(rmw_valid) + int'(maint_valid);
    if (outputs > 1) fail("more than one read output in a cycle");

    if (outputs == 0) begin
      if (ecc_event.valid) fail("ECC event without a read output");
      if (ecc_corr_inc != 0 || ecc_uncorr_inc != 0) fail("ECC counts without a read output");
      if (gate_error) fail("gate error without a read output");
      if (read_exp.size() != 0 && cyc > read_exp[0].out_cycle) begin
        fail($sformatf(
             "read of block %0d issued at %0d never returned",
             read_exp[0].block,
             read_exp[0].cmd_cycle
             ));
        void'(read_exp.pop_front());
      end
      return;
    end

    if (read_exp.size() == 0) begin
      fail("read output with no read outstanding");
      return;
    end

    begin
      read_exp_t exp;
      exp = read_exp.pop_front();
      if (cyc != exp.out_cycle) begin
        fail($sformatf(
             "read of block %0d out at cycle %0d, expected %0d", exp.block, cyc, exp.out_cycle));
      end
      case (exp.kind)
        RTAG_CLIENT: begin
          if (!rb_valid) fail("client read routed elsewhere");
          else begin
            if (int'(rb_port) != exp.src || int'(rb_slot) != exp.slot) fail("client tag wrong");
            if (rb_err != (exp.bad != '0))
              fail($sformatf("rb_err %0d, expected %0d", rb_err, exp.bad != '0));
            if (rb_data != exp.data) begin
              fail($sformatf("client data of block %0d wrong", exp.block));
            end
          end
        end
        RTAG_RMW: begin
          if (!rmw_valid) fail("RMW read routed elsewhere");
          else begin
            if (int'(rmw_idx) != exp.rmw) fail("RMW index wrong");
            if (rmw_bad != exp.bad) fail($sformatf("rmw_bad %b, expected %b", rmw_bad, exp.bad));
            if (rmw_data != exp.data) fail("RMW data wrong");
          end
          rmw_have[exp.rmw]     = 1'b1;
          rmw_exp_data[exp.rmw] = exp.data;
          rmw_exp_bad[exp.rmw]  = exp.bad;
        end
        default: begin
          if (!maint_valid) fail("maintenance read routed elsewhere");
          else if (maint_data != exp.raw) fail("maintenance data wrong");
        end
      endcase

      if (gate_error != exp.gate)
        fail($sformatf("gate_error %0d, expected %0d", gate_error, exp.gate));
      if (int'(ecc_corr_inc) != exp.corr || int'(ecc_uncorr_inc) != exp.uncorr) begin
        fail($sformatf(
             "ECC counts %0d/%0d, expected %0d/%0d",
             ecc_corr_inc,
             ecc_uncorr_inc,
             exp.corr,
             exp.uncorr
             ));
      end
      if (ecc_event.valid != exp.event_valid) begin
        fail($sformatf("ECC event valid %0d, expected %0d", ecc_event.valid, exp.event_valid));
      end else if (exp.event_valid) begin
        if (ecc_event.pc != 1'b1 || ecc_event.bank != blk_bank[exp.block]
            || ecc_event.row != blk_row[exp.block] || ecc_event.col != blk_col[exp.block]) begin
          fail("ECC event address wrong");
        end
        if (int'(ecc_event.word) != exp.event_word || ecc_event.syndrome != exp.event_syndrome
            || ecc_event.uncorrectable != exp.event_uncorr) begin
          fail($sformatf(
               "ECC event word %0d syndrome %h uncorr %0d, expected %0d %h %0d",
               ecc_event.word,
               ecc_event.syndrome,
               ecc_event.uncorrectable,
               exp.event_word,
               exp.event_syndrome,
               exp.event_uncorr
               ));
        end
      end
      n_corrected += exp.corr;
      n_uncorrectable += exp.uncorr;
      if (exp.gate) n_gate++;
    end
  endtask

  // A write is in flight from the cycle after its issue until the cycle
  // before its data is at the PHY, and a read from its command cycle until
  // its burst is released from the tag queue.
  int n_inflight_checks;

  task automatic check_inflight();
    bit expect_wr;
    bit expect_rd;
    expect_wr = 1'b0;
    expect_rd = 1'b0;
    foreach (launch_exp[i]) if (launch_exp[i].cycle > cyc) expect_wr = 1'b1;
    foreach (read_exp[i]) begin
      if ((read_exp[i].cmd_cycle <= cyc) && (read_exp[i].out_cycle - READ_OUT_DELAY >= cyc)) begin
        expect_rd = 1'b1;
      end
    end
    n_inflight_checks++;
    if (wr_inflight !== expect_wr) begin
      fail($sformatf("write in flight %b, expected %b", wr_inflight, expect_wr));
    end
    if (rd_inflight !== expect_rd) begin
      fail($sformatf("read in flight %b, expected %b", rd_inflight, expect_rd));
    end
  endtask

  task automatic check_writes();
    if (free_valid) begin
      if (free_exp.size() == 0) fail("slot freed with no write outstanding");
      else begin
        int slot;
        slot = free_exp.pop_front();
        if (int'(free_slot) != slot)
          fail($sformatf("freed slot %0d, expected %0d", free_slot, slot));
        slot_busy[slot] = 1'b0;
      end
    end

    if (phy_wvalid) begin
      launch_exp_t exp;
      if (launch_exp.size() == 0) begin
        fail("write data at the PHY with no write outstanding");
        return;
      end
      exp = launch_exp.pop_front();
      if (cyc != exp.cycle)
        fail($sformatf("write data at cycle %0d, expected %0d", cyc, exp.cycle));
      if (phy_wphase != exp.phase) fail("write data phase wrong");
      if (phy_wmask != exp.mask) fail($sformatf("wmask %b, expected %b", phy_wmask, exp.mask));
      if (free_exp.size() != 0 && free_exp[0] == -1) fail("free order broken");
      for (int w = 0; w < NUM_WORDS; w++) begin
        if (!exp.mask[w]) begin
          if (phy_wdata[CODE_W*w+:CODE_W] != exp.data[CODE_W*w+:CODE_W]) begin
            fail($sformatf(
                 "write word %0d of block %0d: %h, expected %h",
                 w,
                 exp.block,
                 phy_wdata[CODE_W*w+:CODE_W],
                 exp.data[CODE_W*w+:CODE_W]
                 ));
          end
          mem[exp.block][CODE_W*w+:CODE_W] = phy_wdata[CODE_W*w+:CODE_W];
          blk_poison[exp.block][w]         = exp.poison[w];
        end
      end
      blk_busy[exp.block] = 1'b0;
      if (exp.merge) rmw_busy[exp.rmw] = 1'b0;
    end else if (launch_exp.size() != 0 && launch_exp[0].cycle < cyc) begin
      fail($sformatf("write data for cycle %0d missing", launch_exp[0].cycle));
      void'(launch_exp.pop_front());
    end
  endtask
