// =============================================================================
// tb_datapath_sequence.svh : reset, test steps and the cycle loop
// =============================================================================

  // ===========================================================================
  // Reset
  // ===========================================================================
  task automatic init_memory();
    for (int b = 0; b < NUM_BLOCKS; b++) begin
      logic [22:0] address;
      bit          unique_address;
      do begin
        address        = 23'($urandom);
        unique_address = 1'b1;
        for (int k = 0; k < b; k++) begin
          if ({blk_bank[k], blk_row[k], blk_col[k]} == address) unique_address = 1'b0;
        end
      end while (!unique_address);
      {blk_bank[b], blk_row[b], blk_col[b]} = address;
      mem[b]                                = secded_ref::encode_burst(secded_ref::random_data());
      blk_busy[b]                           = 1'b0;
      blk_poison[b]                         = '0;
    end
  endtask

  // Drop every expectation; the design drops every request in flight
  task automatic forget_traffic();
    read_exp.delete();
    launch_exp.delete();
    free_exp.delete();
    write_ops.delete();
    for (int r = 0; r < NUM_REQS; r++) begin
      req_queue[r].delete();
      req_holding[r] = 1'b0;
      req_wait[r]    = 0;
    end
    for (int s = 0; s < WB_SLOTS; s++) begin
      slot_busy[s]    = 1'b0;
      slot_written[s] = 1'b0;
    end
    for (int k = 0; k < RMW_SLOTS; k++) begin
      rmw_busy[k] = 1'b0;
      rmw_have[k] = 1'b0;
    end
    // Blocks with a write in flight are undefined; give them new contents
    for (int b = 0; b < NUM_BLOCKS; b++) begin
      if (blk_busy[b]) begin
        mem[b]        = secded_ref::encode_burst(secded_ref::random_data());
        blk_busy[b]   = 1'b0;
        blk_poison[b] = '0;
      end
    end
  endtask

  task automatic drive_idle();
    wr_valid       = '0;
    wr_issue_valid = 1'b0;
    wr_issue_phase = 1'b0;
    wr_issue_tag   = '0;
    rd_issue_valid = 1'b0;
    rd_issue_tag   = '0;
    for (int r = 0; r < NUM_REQS; r++) begin
      wr_slot[r] = wb_slot_t'(r * WB_PORT_SLOTS);
      wr_data[r] = '0;
      wr_strb[r] = '0;
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  typedef enum int {
    STEP_RESET,
    STEP_RUN,
    STEP_DRAIN,
    STEP_READBACK,
    STEP_SETTLE,
    STEP_DONE
  } step_e;

  step_e step;
  int    step_cycles;
  int    ops_done;
  int    readback_next;

  task automatic enter_reset(int cycles);
    rst_n       = 1'b0;
    step        = STEP_RESET;
    step_cycles = cycles;
    forget_traffic();
  endtask

  // Decide the step of this cycle
  task automatic advance();
    step_cycles++;
    case (step)
      STEP_RESET: begin
        step_cycles = step_cycles - 2;
        if (step_cycles <= 0) begin
          int lane_end;
          rst_n = 1'b1;
          n_resets++;
          reads_allowed_at = cyc + RECOVERY_CYCLES + 1;
          if (n_resets > 1) begin
            lane_end = 0;
            for (int l = 0; l < NUM_LANES; l++) begin
              if (lane_last[l] > lane_end) lane_end = lane_last[l];
            end
            garbage_until = cyc + RECOVERY_CYCLES - 40;
            if (lane_end >= cyc + RECOVERY_CYCLES) $fatal(1, "stale lanes outlast the window");
          end
          step        = STEP_RUN;
          step_cycles = 0;
        end
      end
      STEP_RUN: begin
        if (reset_at_op >= 0 && ops_done >= reset_at_op && n_resets == 1) begin
          enter_reset(2 + $urandom_range(4));
        end else if (ops_done >= cfg_ops) begin
          step        = STEP_DRAIN;
          step_cycles = 0;
        end
      end
      STEP_DRAIN: begin
        if (read_exp.size() == 0 && launch_exp.size() == 0 && write_ops.size() == 0
            && free_exp.size() == 0) begin
          step        = STEP_READBACK;
          step_cycles = 0;
        end else if (step_cycles > 2000) begin
          fail("traffic did not drain");
          step = STEP_DONE;
        end
      end
      STEP_READBACK: begin
        if (readback_next >= NUM_BLOCKS) begin
          step        = STEP_SETTLE;
          step_cycles = 0;
        end
      end
      STEP_SETTLE: begin
        if (read_exp.size() == 0 && step_cycles > 10) begin
          step = STEP_DONE;
        end else if (step_cycles > 500) begin
          fail("read-back did not finish");
          step = STEP_DONE;
        end
      end
      default: begin
      end
    endcase
  endtask

  // ===========================================================================
  // Cycle
  // ===========================================================================
  // Outputs are checked and inputs driven at the falling edge; the ready
  // handshake settles within the same half cycle.
  task automatic tick();
    @(negedge clk);
    cyc++;
    if (cyc > WATCHDOG) $fatal(1, "cycle watchdog expired");
    if (rst_n) begin
      check_reads();
      check_writes();
      if (cyc >= garbage_until) check_inflight();
    end
    advance();
    drive_idle();
    drive_lanes();
    if (rst_n) begin
      drive_requesters();
      stimulus(step == STEP_RUN || step == STEP_DRAIN, step == STEP_READBACK);
      #1;
      sample_requesters();
    end
  endtask
