// =============================================================================
// cou_tb_pkg.sv : top-level testbench models and bus-functional models
// =============================================================================
//
// Test API
//
// Cycle numbers count core (i_clk) cycles. A value reported for cycle c was
// on the bus between rising edges c and c + 1, time zero counting as edge 0.
//
// cou_axi_txn                    one AXI burst
//   port write id addr len size burst user      request fields
//   data[$] strb[$]                              write beats (strb all ones when left empty)
//   rdata[$] resp[$] bresp                       responses as observed, matched by ID order
//   present_cycle accept_cycle done_cycle        first AxVALID, AxVALID handshake, last R or B
//   done done_ev abandoned                       completion flag, event, dropped by core reset
//   num_beats() sprint()                         beat count, one-line description
//
// cou_axi_observer (virtual)
//   aw_accepted(port, t, cycle)                  AW handshake, t holds the W beats it will send
//   w_done(port, t, cycle)                       WLAST handshake
//   b_received(port, id, resp, cycle)            every B handshake
//   ar_accepted(port, t, cycle)                  AR handshake
//   r_received(port, id, data, resp, last, cycle) every R handshake
//   core_reset(cycle)                            first cycle of a core reset, bursts in flight dropped
//   final_check()                                optional hook at the end of a test
//
// cou_axi_bfm (env.port[p])
//   submit(t)                                    queue a burst, non-blocking
//   wait_done(t)                                 block until t has its response or was abandoned
//   wait_idle()                                  block until every submitted burst is done
//   busy()                                       number of submitted bursts not done
//   outstanding()                                bursts past AW/AR handshake without B or RLAST
//   aw_gap_pct ar_gap_pct w_gap_pct              percent chance of an idle cycle before a valid
//   w_delay                                      cycles from AW valid to the first W beat
//   r_ready_pct b_ready_pct                      percent of cycles with RREADY / BREADY high
//   max_wr_outstanding max_rd_outstanding        bursts in flight per direction (32)
//
// cou_apb_bfm (env.apb)
//   write(addr, data, slverr)                    one APB write on i_pclk
//   read(addr, data, slverr)                     one APB read
//   last_abandoned                               the last transfer was cut by an APB reset
//
// cou_dram_model (env.dram[pc])
//   set_timing(name, value)                      mirror a timing register write (T_RRDS .. RD_LAT)
//   begin_timing_write(name, value)              the write is under way: intervals that start now
//                                                are held to the lower of the old and new values
//   get_timing(name)                             current value of the copy
//   core_reset()                                 restore the timing defaults (env calls it)
//   peek(bank, row, col) poke(bank, row, col, d) raw 576-bit burst
//   peek_data(...) poke_data(..., d512)          data only, poke_data writes correct check bytes
//   flip_bits(bank, row, col, bits)              persistent error injection, bit positions 0..575
//   refresh_check                                per-bank refresh deadline check (always on in tests)
//   mon                                          row sequences, column and REFPB counts (cou_cmd_monitor)
//   pattern_mode pattern_seed                    read-pattern mode state (MRS 15)
//   is_open(bank) open_row_of(bank)              bank state
//   commands count_of(kind) summary()            commands seen, in total and by kind
//   trace                                        log column commands and write data (+DRAM_TRACE)
//
// cou_cmd_monitor (env.dram[pc].mon)
//   col_cmds rd_cmds wr_cmds                     column commands, one data-bus cycle each
//   seqs_rd seqs_wr seqs[$]                      recognised row sequences (cou_row_seq, latest keep_seqs)
//   loose_cols broken seqs_spaced                columns outside sequences, cut candidates, sequences
//                                                with a column spacing above tCCDS
//   ref_cmds ref_time[$] ref_bank[$]             REFPB count and log
//   ref_order_check                              REFPB pairs in VBA order, and the sweep after a core
//                                                reset alone before any ACT, column command or MRS
//
// cou_phy_model (env.phy[pc])
//   inject_read_error(bank, row, col, bits)      flip bits of the next read of that burst only
//   randomize_skews(max_gate, center_spread, vref_spread) random true skews and eye centers
//   set_gate_skew(lane, s) set_read_center(bit, c) set_write_center(bit, c) set_vref_opt(bit, v)
//   gate[9] rd_main[72] rd_probe[72] wr_main[72] wr_probe[72] vref   PHY control state
//   eye_half_width vref_taps_per_code write_half_width              eye model knobs
//   ctl_range_check                              flag PHY control values out of range (on)
//   reads writes                                 bursts returned and captured
//
// cou_env
//   port[4] apb dram[2] phy[2] cycle             components and the current cycle
//   sys                                          clocks, resets and o_irq (cou_sys_if)
//   observers.list[$]                            registered observers
//   add_observer(o)                              register an observer of every port
//   core_reset(cycles) apb_reset(cycles)         hold one reset for that many of its clock cycles
//   wait_cycles(n)                               wait n core cycles
//   set_watchdog(max_cycles)                     fail when the test runs max_cycles more cycles
//   set_progress_timeout(n)                      fail after n cycles with no R or B while busy
//   set_timing(name, value)                      set_timing on both device models
//   program_timing(name, value)                  APB write of the register and set_timing, with
//                                                begin_timing_write for the time of the transfer
//   set_pclk_period(ps)                          APB clock period from its next rising edge
//   error(msg) info(msg) errors()                count and print an error, print, count so far
//   final_check()                                end-of-test checks and observer hooks
//
// Package functions
//   secded_check(d64) secded_syndrome(w72) secded_column(bit)   SECDED (72,64) code
//   secded_encode_burst(d512) burst_data(b576)                  burst with and without check bytes
//   pattern_burst(seed)                                         burst of a read in read-pattern mode
//   timing_name(k) timing_index(name) timing_addr(k)            timing register names and offsets
//   tb_error(source, msg) tb_error_count                        shared error count
//
// A burst in flight at the start of a core reset is abandoned. A burst
// submitted while the core reset is held is presented from the first cycle
// after it. Every device model and PHY check is an error: interval, bank state,
// data bus, write data time and phase, lane collisions, same-cycle command
// rules, the quiet recovery window and PREA after a core reset alone, and the
// per-bank refresh deadline.

package cou_tb_pkg;
  import cou_pkg::*;

  typedef class cou_env;

  // DQ bits per beat, data and check
  localparam int DQ_BITS = 72;

  // ===========================================================================
  // Error counting
  // ===========================================================================
  int unsigned tb_error_count = 0;
  int unsigned tb_error_limit = 50;
  bit          tb_verbose     = 0;

  function automatic void tb_error(string source, string msg);
    tb_error_count++;
    $display("[%0t] ERROR %s: %s", $time, source, msg);
    if (tb_error_count >= tb_error_limit) begin
      $fatal(1, "TEST FAILED: error limit of %0d reached", tb_error_limit);
    end
  endfunction

  function automatic void tb_info(string source, string msg);
    $display("[%0t] %s: %s", $time, source, msg);
  endfunction

  // ===========================================================================
  // Timing table copy
  // ===========================================================================
  localparam int NUM_TIMING = 22;

  typedef enum int {
    TM_RRDS,
    TM_RRDL,
    TM_CCDS,
    TM_CCDL,
    TM_RC,
    TM_RCDRD,
    TM_RCDWR,
    TM_RAS,
    TM_RP,
    TM_RTP,
    TM_WR,
    TM_RFCPB,
    TM_RREFD,
    TM_FAW,
    TM_RTW,
    TM_WTR,
    TM_R2RS,
    TM_W2WS,
    TM_REFIPB,
    TM_RL,
    TM_WL,
    TM_RD_LAT
  } timing_e;

  function automatic string timing_name(int k);
    case (k)
      TM_RRDS:   return "T_RRDS";
      TM_RRDL:   return "T_RRDL";
      TM_CCDS:   return "T_CCDS";
      TM_CCDL:   return "T_CCDL";
      TM_RC:     return "T_RC";
      TM_RCDRD:  return "T_RCDRD";
      TM_RCDWR:  return "T_RCDWR";
      TM_RAS:    return "T_RAS";
      TM_RP:     return "T_RP";
      TM_RTP:    return "T_RTP";
      TM_WR:     return "T_WR";
      TM_RFCPB:  return "T_RFCPB";
      TM_RREFD:  return "T_RREFD";
      TM_FAW:    return "T_FAW";
      TM_RTW:    return "T_RTW";
      TM_WTR:    return "T_WTR";
      TM_R2RS:   return "T_R2RS";
      TM_W2WS:   return "T_W2WS";
      TM_REFIPB: return "T_REFIPB";
      TM_RL:     return "RL";
      TM_WL:     return "WL";
      TM_RD_LAT: return "RD_LAT";
      default:   return "?";
    endcase
  endfunction

  // Register offset of timing k
  function automatic bit [11:0] timing_addr(int k);
    return 12'h040 + 12'(4 * k);
  endfunction

  function automatic int timing_index(string name);
    string upper = name.toupper();
    for (int k = 0; k < NUM_TIMING; k++) begin
      if (timing_name(k) == upper) return k;
    end
    return -1;
  endfunction

  function automatic int unsigned timing_mask(int k);
    if (k == TM_RFCPB || k == TM_REFIPB) return 32'hFFFF;
    if (k == TM_RD_LAT) return 32'h3F;
    return 32'hFF;
  endfunction

  function automatic int unsigned timing_default(int k);
    case (k)
      TM_RRDS:   return TIMING_DEFAULT.t_rrds;
      TM_RRDL:   return TIMING_DEFAULT.t_rrdl;
      TM_CCDS:   return TIMING_DEFAULT.t_ccds;
      TM_CCDL:   return TIMING_DEFAULT.t_ccdl;
      TM_RC:     return TIMING_DEFAULT.t_rc;
      TM_RCDRD:  return TIMING_DEFAULT.t_rcdrd;
      TM_RCDWR:  return TIMING_DEFAULT.t_rcdwr;
      TM_RAS:    return TIMING_DEFAULT.t_ras;
      TM_RP:     return TIMING_DEFAULT.t_rp;
      TM_RTP:    return TIMING_DEFAULT.t_rtp;
      TM_WR:     return TIMING_DEFAULT.t_wr;
      TM_RFCPB:  return TIMING_DEFAULT.t_rfcpb;
      TM_RREFD:  return TIMING_DEFAULT.t_rrefd;
      TM_FAW:    return TIMING_DEFAULT.t_faw;
      TM_RTW:    return TIMING_DEFAULT.t_rtw;
      TM_WTR:    return TIMING_DEFAULT.t_wtr;
      TM_R2RS:   return TIMING_DEFAULT.t_r2rs;
      TM_W2WS:   return TIMING_DEFAULT.t_w2ws;
      TM_REFIPB: return TIMING_DEFAULT.t_refipb;
      TM_RL:     return TIMING_DEFAULT.rl;
      TM_WL:     return TIMING_DEFAULT.wl;
      TM_RD_LAT: return TIMING_DEFAULT.rd_lat;
      default:   return 0;
    endcase
  endfunction

  // ===========================================================================
  // SECDED (72,64) and read-pattern helpers
  // ===========================================================================
  bit [7:0] secded_columns[64];
  bit       secded_ready = 0;

  function automatic void secded_build();
    int n3 = 0;
    int n5 = 0;
    for (int v = 0; v < 256; v++) begin
      bit [7:0] value = 8'(v);
      if ($countones(value) == 3 && n3 < 56) begin
        secded_columns[n3] = value;
        n3++;
      end else if ($countones(value) == 5 && n5 < 8) begin
        secded_columns[56 + n5] = value;
        n5++;
      end
    end
    secded_ready = 1;
  endfunction

  function automatic bit [7:0] secded_check(bit [63:0] data);
    bit [7:0] check = '0;
    if (!secded_ready) secded_build();
    for (int i = 0; i < 64; i++) begin
      if (data[i]) check ^= secded_columns[i];
    end
    return check;
  endfunction

  // Column of codeword bit d (data 0..63, check 64..71)
  function automatic bit [7:0] secded_column(int d);
    if (!secded_ready) secded_build();
    if (d < 64) return secded_columns[d];
    return 8'(1 << (d - 64));
  endfunction

  function automatic bit [7:0] secded_syndrome(bit [71:0] word);
    return word[71:64] ^ secded_check(word[63:0]);
  endfunction

  // 512 data bits to a 576-bit burst with check bytes
  function automatic bit [575:0] secded_encode_burst(bit [511:0] data);
    bit [575:0] burst;
    for (int w = 0; w < 8; w++) begin
      burst[72*w+:64]    = data[64*w+:64];
      burst[72*w+64+:8]  = secded_check(data[64*w+:64]);
    end
    return burst;
  endfunction

  function automatic bit [511:0] burst_data(bit [575:0] burst);
    bit [511:0] data;
    for (int w = 0; w < 8; w++) data[64*w+:64] = burst[72*w+:64];
    return data;
  endfunction

  function automatic bit [15:0] lfsr_step(bit [15:0] s);
    return {s[14:0], s[15] ^ s[13] ^ s[12] ^ s[10]};
  endfunction

  // Burst returned by any read in read-pattern mode
  function automatic bit [575:0] pattern_burst(bit [12:0] seed);
    bit [575:0] burst;
    for (int l = 0; l < NUM_LANES; l++) begin
      bit [15:0] s = {seed, 3'b001} ^ {4'(l), 12'h000};
      for (int w = 0; w < 8; w++) begin
        burst[72*w+8*l+:8] = s[7:0];
        repeat (8) s = lfsr_step(s);
      end
    end
    return burst;
  endfunction

  // ===========================================================================
  // Timing copy
  // ===========================================================================
  class cou_timing_copy;
    int unsigned value[NUM_TIMING];

    function new();
      restore();
    endfunction

    function void restore();
      for (int k = 0; k < NUM_TIMING; k++) value[k] = timing_default(k);
    endfunction

    function longint t(int k);
      return longint'(value[k]);
    endfunction
  endclass

  // ===========================================================================
  // AXI transaction
  // ===========================================================================
  class cou_axi_txn;
    int          port;
    bit          write;
    bit [5:0]    id;
    bit [29:0]   addr;
    bit [7:0]    len;
    bit [2:0]    size = 3'd6;
    bit [1:0]    burst = 2'b01;
    bit          user;
    bit [511:0]  data[$];
    bit [63:0]   strb[$];

    bit [511:0]  rdata[$];
    bit [1:0]    resp[$];
    bit [1:0]    bresp;

    longint      present_cycle = -1;
    longint      accept_cycle = -1;
    longint      done_cycle = -1;
    bit          done;
    bit          abandoned;
    event        done_ev;

    // BFM bookkeeping
    bit          accepted;
    bit          wlast_sent;
    longint      w_start_cycle;

    function int num_beats();
      return int'(len) + 1;
    endfunction

    function string sprint();
      return $sformatf("%s port %0d id %0d addr 0x%08h len %0d size %0d burst %0d user %0d",
                       write ? "WR" : "RD", port, id, addr, len, size, burst, user);
    endfunction
  endclass

  // ===========================================================================
  // Observer of every port
  // ===========================================================================
  virtual class cou_axi_observer;
    pure virtual function void aw_accepted(int port, cou_axi_txn t, longint cycle);
    pure virtual function void w_done(int port, cou_axi_txn t, longint cycle);
    pure virtual function void b_received(int port, bit [5:0] id, bit [1:0] resp, longint cycle);
    pure virtual function void ar_accepted(int port, cou_axi_txn t, longint cycle);
    pure virtual function void r_received(int port, bit [5:0] id, bit [511:0] data,
                                          bit [1:0] resp, bit last, longint cycle);
    pure virtual function void core_reset(longint cycle);
    virtual function void final_check();
    endfunction
  endclass

  class cou_observer_list;
    cou_axi_observer list[$];
  endclass

  // ===========================================================================
  // AXI bus-functional model, one port
  // ===========================================================================
  class cou_axi_bfm;
    virtual cou_axi_if vif;
    int                port;
    string             name;
    cou_observer_list  observers;

    // Knobs
    int aw_gap_pct = 0;
    int ar_gap_pct = 0;
    int w_gap_pct = 0;
    int w_delay = 0;
    int r_ready_pct = 100;
    int b_ready_pct = 100;
    int max_wr_outstanding = MAX_BURSTS;
    int max_rd_outstanding = MAX_BURSTS;

    // Request queues
    cou_axi_txn aw_pend[$];
    cou_axi_txn ar_pend[$];
    cou_axi_txn w_pend[$];
    cou_axi_txn aw_cur;
    cou_axi_txn ar_cur;
    cou_axi_txn w_cur;
    bit         aw_busy;
    bit         ar_busy;
    bit         w_busy;
    bit         w_valid_q;
    int         w_beat;

    // Outstanding bursts by ID
    cou_axi_txn wr_out[64][$];
    cou_axi_txn rd_out[64][$];
    int         n_wr_out;
    int         n_rd_out;
    int         n_pending;

    // Response channel state
    bit         r_ready_q;
    bit         b_ready_q;
    bit         r_in_burst;
    bit [5:0]   r_burst_id;
    bit         r_stall;
    bit [5:0]   r_stall_id;
    bit [511:0] r_stall_data;
    bit [1:0]   r_stall_resp;
    bit         r_stall_last;
    bit         b_stall;
    bit [5:0]   b_stall_id;
    bit [1:0]   b_stall_resp;

    // Statistics
    longint     responses;
    longint     r_beats;
    longint     b_count;

    function new(int port, virtual cou_axi_if vif, cou_observer_list observers);
      this.port = port;
      this.vif = vif;
      this.observers = observers;
      this.name = $sformatf("axi%0d", port);
    endfunction

    function void err(string msg);
      tb_error(name, msg);
    endfunction

    // Defined values on every input from time zero
    function void init();
      vif.awvalid = 0;
      vif.awid = '0;
      vif.awaddr = '0;
      vif.awlen = '0;
      vif.awsize = '0;
      vif.awburst = '0;
      vif.awuser = '0;
      vif.wvalid = 0;
      vif.wdata = '0;
      vif.wstrb = '0;
      vif.wlast = 0;
      vif.bready = 0;
      vif.arvalid = 0;
      vif.arid = '0;
      vif.araddr = '0;
      vif.arlen = '0;
      vif.arsize = '0;
      vif.arburst = '0;
      vif.aruser = '0;
      vif.rready = 0;
    endfunction

    // -------------------------------------------------------------------------
    // Test side
    // -------------------------------------------------------------------------
    function void submit(cou_axi_txn t);
      t.port = port;
      t.done = 0;
      t.abandoned = 0;
      t.accepted = 0;
      t.wlast_sent = 0;
      t.rdata.delete();
      t.resp.delete();
      if (t.write) begin
        if (t.data.size() != t.num_beats()) begin
          err($sformatf("submit: %s has %0d data beats, expected %0d", t.sprint(), t.data.size(),
                        t.num_beats()));
          while (t.data.size() < t.num_beats()) t.data.push_back('0);
        end
        if (t.strb.size() == 0) begin
          repeat (t.num_beats()) t.strb.push_back('1);
        end else if (t.strb.size() != t.num_beats()) begin
          err($sformatf("submit: %s has %0d strobe beats, expected %0d", t.sprint(), t.strb.size(),
                        t.num_beats()));
          while (t.strb.size() < t.num_beats()) t.strb.push_back('1);
        end
        aw_pend.push_back(t);
      end else begin
        ar_pend.push_back(t);
      end
      n_pending++;
    endfunction

    task wait_done(cou_axi_txn t);
      while (!t.done) @(posedge vif.clk);
    endtask

    task wait_idle();
      while (n_pending != 0) @(posedge vif.clk);
    endtask

    function int busy();
      return n_pending;
    endfunction

    function int outstanding();
      return n_wr_out + n_rd_out;
    endfunction

    // -------------------------------------------------------------------------
    // Cycle step: sample the cycle that just ended, drive the next one
    // -------------------------------------------------------------------------
    function void step(longint cycle, bit rst_now, bit rst_next);
      if (rst_now) check_quiet(cycle);
      else sample(cycle);

      if (rst_next && !rst_now) abandon_all(cycle);

      if (rst_next) begin
        drive_idle();
      end else begin
        drive(cycle);
      end
    endfunction

    function void check_quiet(longint cycle);
      if (vif.awready || vif.wready || vif.arready || vif.bvalid || vif.rvalid) begin
        err($sformatf("cycle %0d: in core reset, expected AWREADY WREADY ARREADY BVALID RVALID all 0, saw %0b%0b%0b%0b%0b",
                      cycle, vif.awready, vif.wready, vif.arready, vif.bvalid, vif.rvalid));
      end
      r_stall = 0;
      b_stall = 0;
      r_in_burst = 0;
    endfunction

    function void complete(cou_axi_txn t, longint cycle);
      t.done = 1;
      t.done_cycle = cycle;
      n_pending--;
      ->t.done_ev;
    endfunction

    function void sample(longint cycle);
      // Responses first, against the state before this cycle's requests
      sample_b(cycle);
      sample_r(cycle);

      // AW
      if (aw_busy && vif.awready) begin
        aw_busy = 0;
        aw_cur.accepted = 1;
        aw_cur.accept_cycle = cycle;
        wr_out[aw_cur.id].push_back(aw_cur);
        n_wr_out++;
        foreach (observers.list[i]) observers.list[i].aw_accepted(port, aw_cur, cycle);
      end

      // W
      if (w_valid_q && vif.wready) begin
        if (!w_cur.accepted) begin
          err($sformatf("cycle %0d: W beat %0d of %s accepted before its AW", cycle, w_beat,
                        w_cur.sprint()));
        end
        w_valid_q = 0;
        w_beat++;
        if (w_beat == w_cur.num_beats()) begin
          w_cur.wlast_sent = 1;
          w_busy = 0;
          foreach (observers.list[i]) observers.list[i].w_done(port, w_cur, cycle);
        end
      end

      // AR
      if (ar_busy && vif.arready) begin
        ar_busy = 0;
        ar_cur.accepted = 1;
        ar_cur.accept_cycle = cycle;
        rd_out[ar_cur.id].push_back(ar_cur);
        n_rd_out++;
        foreach (observers.list[i]) observers.list[i].ar_accepted(port, ar_cur, cycle);
      end
    endfunction

    function void sample_b(longint cycle);
      bit [5:0] id;
      bit [1:0] resp;
      if (b_stall && (!vif.bvalid || vif.bid != b_stall_id || vif.bresp != b_stall_resp)) begin
        err($sformatf("cycle %0d: B changed before its handshake, expected valid id %0d resp %0d, saw valid %0b id %0d resp %0d",
                      cycle, b_stall_id, b_stall_resp, vif.bvalid, vif.bid, vif.bresp));
      end
      b_stall = vif.bvalid && !b_ready_q;
      b_stall_id = vif.bid;
      b_stall_resp = vif.bresp;
      if (!(vif.bvalid && b_ready_q)) return;

      id = vif.bid;
      resp = vif.bresp;
      responses++;
      b_count++;
      foreach (observers.list[i]) observers.list[i].b_received(port, id, resp, cycle);
      if (wr_out[id].size() == 0) begin
        err($sformatf("cycle %0d: B for id %0d resp %0d with no write outstanding on that id", cycle,
                      id, resp));
        return;
      end
      begin
        cou_axi_txn t = wr_out[id].pop_front();
        n_wr_out--;
        if (!t.wlast_sent) begin
          err($sformatf("cycle %0d: B for %s before its WLAST handshake", cycle, t.sprint()));
        end
        t.bresp = resp;
        if (w_cur == t && w_busy) begin
          w_busy = 0;
          w_valid_q = 0;
        end
        complete(t, cycle);
      end
    endfunction

    function void sample_r(longint cycle);
      bit [5:0] id;
      if (r_stall && (!vif.rvalid || vif.rid != r_stall_id || vif.rresp != r_stall_resp ||
                      vif.rlast != r_stall_last || vif.rdata != r_stall_data)) begin
        err($sformatf("cycle %0d: R changed before its handshake (id %0d, saw valid %0b id %0d)", cycle,
                      r_stall_id, vif.rvalid, vif.rid));
      end
      r_stall = vif.rvalid && !r_ready_q;
      r_stall_id = vif.rid;
      r_stall_resp = vif.rresp;
      r_stall_last = vif.rlast;
      r_stall_data = vif.rdata;
      if (!(vif.rvalid && r_ready_q)) return;

      id = vif.rid;
      responses++;
      r_beats++;
      foreach (observers.list[i]) begin
        observers.list[i].r_received(port, id, vif.rdata, vif.rresp, vif.rlast, cycle);
      end
      if (r_in_burst && id != r_burst_id) begin
        err($sformatf("cycle %0d: R beat of id %0d interleaved into the burst of id %0d", cycle, id,
                      r_burst_id));
      end
      if (rd_out[id].size() == 0) begin
        err($sformatf("cycle %0d: R beat for id %0d with no read outstanding on that id", cycle, id));
        r_in_burst = !vif.rlast;
        r_burst_id = id;
        return;
      end
      begin
        cou_axi_txn t = rd_out[id][0];
        bit expect_last;
        t.rdata.push_back(vif.rdata);
        t.resp.push_back(vif.rresp);
        expect_last = (t.rdata.size() == t.num_beats());
        if (vif.rlast != expect_last) begin
          err($sformatf("cycle %0d: %s beat %0d: expected RLAST %0b, saw %0b", cycle, t.sprint(),
                        t.rdata.size() - 1, expect_last, vif.rlast));
        end
        if (vif.rlast || expect_last) begin
          void'(rd_out[id].pop_front());
          n_rd_out--;
          complete(t, cycle);
          r_in_burst = 0;
        end else begin
          r_in_burst = 1;
          r_burst_id = id;
        end
      end
    endfunction

    function void abandon(cou_axi_txn t, longint cycle);
      if (t == null || t.done) return;
      t.abandoned = 1;
      complete(t, cycle);
    endfunction

    function void abandon_all(longint cycle);
      int n = n_pending;
      foreach (aw_pend[i]) abandon(aw_pend[i], cycle);
      foreach (ar_pend[i]) abandon(ar_pend[i], cycle);
      foreach (w_pend[i]) abandon(w_pend[i], cycle);
      if (aw_busy) abandon(aw_cur, cycle);
      if (ar_busy) abandon(ar_cur, cycle);
      if (w_busy) abandon(w_cur, cycle);
      for (int id = 0; id < 64; id++) begin
        foreach (wr_out[id][i]) abandon(wr_out[id][i], cycle);
        foreach (rd_out[id][i]) abandon(rd_out[id][i], cycle);
        wr_out[id].delete();
        rd_out[id].delete();
      end
      aw_pend.delete();
      ar_pend.delete();
      w_pend.delete();
      aw_busy = 0;
      ar_busy = 0;
      w_busy = 0;
      w_valid_q = 0;
      n_wr_out = 0;
      n_rd_out = 0;
      r_in_burst = 0;
      r_stall = 0;
      b_stall = 0;
      if (n > 0 && tb_verbose) tb_info(name, $sformatf("core reset abandoned %0d bursts", n));
    endfunction

    function void drive_idle();
      vif.awvalid <= 0;
      vif.wvalid <= 0;
      vif.wlast <= 0;
      vif.arvalid <= 0;
      vif.bready <= 0;
      vif.rready <= 0;
      r_ready_q = 0;
      b_ready_q = 0;
    endfunction

    function bit chance(int pct);
      if (pct <= 0) return 0;
      if (pct >= 100) return 1;
      return $urandom_range(99) < pct;
    endfunction

    function void drive(longint cycle);
      // AW
      if (!aw_busy && aw_pend.size() != 0 && n_wr_out < max_wr_outstanding && !chance(aw_gap_pct))
      begin
        aw_cur = aw_pend.pop_front();
        aw_cur.present_cycle = cycle + 1;
        aw_cur.w_start_cycle = cycle + 1 + w_delay;
        aw_busy = 1;
        w_pend.push_back(aw_cur);
        vif.awid <= aw_cur.id;
        vif.awaddr <= aw_cur.addr;
        vif.awlen <= aw_cur.len;
        vif.awsize <= aw_cur.size;
        vif.awburst <= aw_cur.burst;
        vif.awuser <= aw_cur.user;
      end
      vif.awvalid <= aw_busy;

      // W, in AW order
      if (!w_busy && w_pend.size() != 0 && cycle + 1 >= w_pend[0].w_start_cycle) begin
        w_cur = w_pend.pop_front();
        w_busy = 1;
        w_beat = 0;
        w_valid_q = 0;
      end
      if (w_busy && !w_valid_q && !chance(w_gap_pct)) begin
        w_valid_q = 1;
        vif.wdata <= w_cur.data[w_beat];
        vif.wstrb <= w_cur.strb[w_beat];
        vif.wlast <= (w_beat == w_cur.num_beats() - 1);
      end
      vif.wvalid <= w_valid_q;

      // AR
      if (!ar_busy && ar_pend.size() != 0 && n_rd_out < max_rd_outstanding && !chance(ar_gap_pct))
      begin
        ar_cur = ar_pend.pop_front();
        ar_cur.present_cycle = cycle + 1;
        ar_busy = 1;
        vif.arid <= ar_cur.id;
        vif.araddr <= ar_cur.addr;
        vif.arlen <= ar_cur.len;
        vif.arsize <= ar_cur.size;
        vif.arburst <= ar_cur.burst;
        vif.aruser <= ar_cur.user;
      end
      vif.arvalid <= ar_busy;

      // Response backpressure
      r_ready_q = chance(r_ready_pct);
      b_ready_q = chance(b_ready_pct);
      vif.rready <= r_ready_q;
      vif.bready <= b_ready_q;
    endfunction

    function void final_check();
      if (n_pending != 0) begin
        err($sformatf("end of test with %0d bursts not done (%0d writes and %0d reads outstanding)",
                      n_pending, n_wr_out, n_rd_out));
      end
    endfunction
  endclass

  // ===========================================================================
  // APB bus-functional model
  // ===========================================================================
  class cou_apb_bfm;
    virtual cou_apb_if vif;
    semaphore          lock;
    int                timeout_cycles = 1000;
    bit                last_abandoned;

    function new(virtual cou_apb_if vif);
      this.vif = vif;
      lock = new(1);
    endfunction

    function void init();
      vif.psel = 0;
      vif.penable = 0;
      vif.pwrite = 0;
      vif.paddr = '0;
      vif.pwdata = '0;
    endfunction

    task write(bit [11:0] addr, bit [31:0] data, output bit slverr);
      bit [31:0] unused;
      transfer(1, addr, data, unused, slverr);
    endtask

    task read(bit [11:0] addr, output bit [31:0] data, output bit slverr);
      transfer(0, addr, '0, data, slverr);
    endtask

    task transfer(bit write, bit [11:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
                  output bit slverr);
      int waited = 0;
      lock.get(1);
      last_abandoned = 0;
      rdata = '0;
      slverr = 1;

      @(posedge vif.pclk);
      while (!vif.prst_n) @(posedge vif.pclk);

      // Setup
      vif.psel <= 1;
      vif.penable <= 0;
      vif.pwrite <= write;
      vif.paddr <= addr;
      vif.pwdata <= wdata;
      @(posedge vif.pclk);

      // Access
      if (vif.prst_n) begin
        vif.penable <= 1;
        forever begin
          @(posedge vif.pclk);
          if (!vif.prst_n) break;
          if (vif.pready) begin
            slverr = vif.pslverr;
            rdata = vif.prdata;
            break;
          end
          waited++;
          if (waited > timeout_cycles) begin
            tb_error("apb", $sformatf("%s 0x%03h: no PREADY after %0d cycles", write ? "write" : "read",
                                      addr, timeout_cycles));
            break;
          end
        end
      end
      if (!vif.prst_n) last_abandoned = 1;
      vif.psel <= 0;
      vif.penable <= 0;
      lock.put(1);
    endtask
  endclass

  // ===========================================================================
  // Row sequence and data-bus monitor, one pseudo-channel
  // ===========================================================================
  // One recognised row sequence
  class cou_row_seq;
    int     pc;
    bit     write;
    int     vba;
    int     row;
    longint act_a;
    longint act_b;
    longint first_col;
    longint last_col;
    longint max_spacing;

    function string sprint();
      return $sformatf("%s_row pc %0d VBA %0d row %0d: ACT A at tck %0d, ACT B +%0d, columns %0d to %0d, widest column spacing %0d tCK",
                       write ? "WR" : "RD", pc, vba, row, act_a, act_b - act_a, first_col, last_col,
                       max_spacing);
    endfunction
  endclass

  // A row sequence is ACT A and ACT B of one row of a VBA, then 64 column
  // commands of one direction alternating A0, B0, A1, B1 .. A31, B31 with no
  // other column command of the pseudo-channel between them, auto-precharge
  // on A31 and B31 and on no other. Every other column command is counted as
  // column-path traffic. Each column command is one data-bus cycle.
  class cou_cmd_monitor;
    int          pc;
    string       name;

    // Bank state as seen on the command stream
    bit          open[NUM_BANKS];
    bit [13:0]   act_row[NUM_BANKS];
    longint      act_time[NUM_BANKS];
    int          cols_since_act[NUM_BANKS];

    // Candidate sequence being recognised
    int          run_len;
    bit          run_write;
    int          run_bank_a;
    bit [13:0]   run_row;
    longint      run_first;
    longint      run_prev;
    longint      run_spacing;

    // Counts
    longint      col_cmds;
    longint      rd_cmds;
    longint      wr_cmds;
    longint      loose_cols;
    longint      seqs_rd;
    longint      seqs_wr;
    longint      seqs_spaced;
    longint      broken;
    longint      ref_cmds;
    cou_row_seq  seqs[$];
    longint      ref_time[$];
    int          ref_bank[$];
    int          keep_seqs = 4096;
    longint      t_ccds = 2;

    // Refresh order: pairs to banks A and B of one VBA, VBAs in order, and
    // after a core reset alone the sweep of every VBA before any ACT, column
    // command or MRS
    int          ref_next_vba;
    int          ref_vba;
    bit          ref_second;
    int          sweep_left;
    bit          ref_order_check = 1;

    function new(int pc, string name);
      this.pc   = pc;
      this.name = name;
    endfunction

    function void check_refpb(longint t, int b);
      int vba = {b[3], b[1:0]};
      if (sweep_left > 0) sweep_left--;
      if (!ref_order_check) return;
      if (!ref_second) begin
        if (b[2] || vba != ref_next_vba) begin
          tb_error(name, $sformatf("REFPB bank %0d at tck %0d (cycle %0d): expected the first REFPB of the next batch, bank %0d of VBA %0d",
                                   b, t, t / 2, {ref_next_vba[2], 1'b0, ref_next_vba[1:0]}, ref_next_vba));
        end
        ref_vba    = vba;
        ref_second = !b[2];
        if (b[2]) ref_next_vba = (vba + 1) % 8;
      end else begin
        if (b != {ref_vba[2], 1'b1, ref_vba[1:0]}) begin
          tb_error(name, $sformatf("REFPB bank %0d at tck %0d (cycle %0d): expected the second REFPB of the batch of VBA %0d, bank %0d",
                                   b, t, t / 2, ref_vba, {ref_vba[2], 1'b1, ref_vba[1:0]}));
        end
        ref_second   = 0;
        ref_next_vba = (vba + 1) % 8;
      end
    endfunction

    function void check_sweep(longint t, cmd_e kind, int b);
      if (sweep_left == 0) return;
      tb_error(name, $sformatf("%s bank %0d at tck %0d (cycle %0d) after a core reset with %0d REFPB of the sweep still to come",
                               kind.name(), b, t, t / 2, sweep_left));
      sweep_left = 0;
    endfunction

    function longint seqs_total();
      return seqs_rd + seqs_wr;
    endfunction

    // Columns of an unfinished candidate are column-path traffic
    function void drop_run();
      if (run_len > 0) begin
        loose_cols += run_len;
        broken++;
      end
      run_len = 0;
    endfunction

    function bit starts_run(longint t, cmd_e kind, int b, bit [13:0] row, int col);
      int bb = b + 4;
      if (b[2] || col != 0 || !(kind inside {CMD_RD, CMD_WR})) return 0;
      if (!open[b] || !open[bb] || act_row[b] != row || act_row[bb] != row) return 0;
      if (!(act_time[b] < act_time[bb])) return 0;
      if (cols_since_act[b] != 0 || cols_since_act[bb] != 0) return 0;
      run_len     = 1;
      run_write   = (kind == CMD_WR);
      run_bank_a  = b;
      run_row     = row;
      run_first   = t;
      run_prev    = t;
      run_spacing = 0;
      return 1;
    endfunction

    function bit extends_run(longint t, cmd_e kind, int b, bit [13:0] row, int col);
      int  want_bank = run_bank_a + ((run_len % 2) ? 4 : 0);
      int  want_col  = run_len / 2;
      bit  last      = (want_col == 31);
      bit  is_write  = kind inside {CMD_WR, CMD_WRA};
      bit  auto_pre  = kind inside {CMD_RDA, CMD_WRA};
      if (b != want_bank || col != want_col || row != run_row) return 0;
      if (is_write != run_write || auto_pre != last) return 0;
      if (t - run_prev > run_spacing) run_spacing = t - run_prev;
      run_prev = t;
      run_len++;
      return 1;
    endfunction

    function void finish_run(longint t);
      cou_row_seq s = new();
      s.pc          = pc;
      s.write       = run_write;
      s.vba         = {run_bank_a[3], run_bank_a[1:0]};
      s.row         = run_row;
      s.act_a       = act_time[run_bank_a];
      s.act_b       = act_time[run_bank_a + 4];
      s.first_col   = run_first;
      s.last_col    = t;
      s.max_spacing = run_spacing;
      if (run_write) seqs_wr++;
      else seqs_rd++;
      if (run_spacing > t_ccds) seqs_spaced++;
      seqs.push_back(s);
      if (seqs.size() > keep_seqs) void'(seqs.pop_front());
      run_len = 0;
    endfunction

    // One command as the device sees it, in issue order
    function void observe(longint t, cmd_e kind, bit [3:0] bank, bit [13:0] row, bit [4:0] col);
      int b = bank;
      case (kind)
        CMD_ACT: begin
          check_sweep(t, kind, b);
          open[b]           = 1;
          act_row[b]        = row;
          act_time[b]       = t;
          cols_since_act[b] = 0;
        end
        CMD_PRE: open[b] = 0;
        CMD_PREA: begin
          for (int i = 0; i < NUM_BANKS; i++) open[i] = 0;
        end
        CMD_REFPB: begin
          ref_cmds++;
          ref_time.push_back(t);
          ref_bank.push_back(b);
          check_refpb(t, b);
        end
        CMD_MRS: check_sweep(t, kind, b);
        CMD_RD, CMD_RDA, CMD_WR, CMD_WRA: begin
          bit [13:0] r = act_row[b];
          check_sweep(t, kind, b);
          col_cmds++;
          if (kind inside {CMD_RD, CMD_RDA}) rd_cmds++;
          else wr_cmds++;
          if (run_len > 0 && !extends_run(t, kind, b, r, col)) drop_run();
          if (run_len == 0 && !starts_run(t, kind, b, r, col)) loose_cols++;
          if (run_len == 64) finish_run(t);
          cols_since_act[b]++;
          if (kind inside {CMD_RDA, CMD_WRA}) open[b] = 0;
        end
        default: ;
      endcase
    endfunction

    // The controller's queues and refresh schedule are lost in a core reset,
    // so a cut candidate is column traffic and a cut batch is not finished
    function void core_reset(bit alone);
      drop_run();
      ref_second   = 0;
      ref_next_vba = 0;
      sweep_left   = alone ? 2 * NUM_VBAS : 0;
    endfunction

    function string summary();
      return $sformatf("%0d column commands (%0d RD, %0d WR), %0d RD_row and %0d WR_row sequences, %0d columns outside sequences, %0d incomplete candidates, %0d REFPB",
                       col_cmds, rd_cmds, wr_cmds, seqs_rd, seqs_wr, loose_cols, broken, ref_cmds);
    endfunction
  endclass

  // ===========================================================================
  // DRAM device model, one pseudo-channel
  // ===========================================================================
  class cou_dram_model;
    string          name;
    int             pc;
    cou_timing_copy tm;

    // Contents, 576-bit bursts keyed by {bank, row, col}
    bit [575:0]     mem[bit [22:0]];

    // Bank state
    bit             open[NUM_BANKS];
    bit [13:0]      open_row[NUM_BANKS];
    longint         act_time[NUM_BANKS];
    longint         ap_time[NUM_BANKS];
    bit             ap_pending[NUM_BANKS];

    // Earliest tCK for the next command, by interval
    longint         due_rcdrd[NUM_BANKS];
    longint         due_rcdwr[NUM_BANKS];
    longint         due_ras[NUM_BANKS];
    longint         due_rc[NUM_BANKS];
    longint         due_rp[NUM_BANKS];
    longint         due_rtp[NUM_BANKS];
    longint         due_wr[NUM_BANKS];
    longint         due_rfc[NUM_BANKS];
    longint         due_rrdl[NUM_GROUPS];
    longint         due_ccdl[NUM_GROUPS];
    longint         due_rrds;
    longint         due_ccds;
    longint         due_rtw;
    longint         due_wtr;
    longint         due_rrefd;
    longint         faw_due[$];

    // Data bus occupancy
    longint         bus_start[$];
    longint         bus_end[$];
    longint         bus_cmd[$];

    // Writes waiting for their data
    longint         wr_due[$];
    longint         wr_issue_cycle[$];
    bit [22:0]      wr_key[$];

    // Refresh deadlines
    bit             refresh_check = 1;
    longint         last_ref[NUM_BANKS];
    longint         last_ref_check;

    // Read-pattern mode
    bit             pattern_mode;
    bit [12:0]      pattern_seed;

    // Reset window bookkeeping
    bit             armed;
    longint         last_rst_cycle = -1;

    // Statistics
    longint         commands;
    longint         count[cmd_e];
    cou_cmd_monitor mon;

    // Column command and write data log (+DRAM_TRACE)
    bit             trace;

    // Offline checking of the model itself
    bit             capture_errors;
    string          captured[$];

    function new(int pc, string name = "");
      this.pc = pc;
      this.name = (name == "") ? $sformatf("dram%0d", pc) : name;
      tm = new();
      mon = new(pc, this.name);
      for (int b = 0; b < NUM_BANKS; b++) begin
        due_rcdrd[b] = 0;
        due_rcdwr[b] = 0;
        due_ras[b] = 0;
        due_rc[b] = 0;
        due_rp[b] = 0;
        due_rtp[b] = 0;
        due_wr[b] = 0;
        due_rfc[b] = 0;
        last_ref[b] = 0;
      end
      if ($test$plusargs("DRAM_TRACE")) trace = 1;
    endfunction

    function void err(string msg);
      if (capture_errors) captured.push_back(msg);
      else tb_error(name, msg);
    endfunction

    // -------------------------------------------------------------------------
    // Configuration
    // -------------------------------------------------------------------------
    function void set_timing(string tname, int unsigned value);
      int k = timing_index(tname);
      if (k < 0) begin
        err($sformatf("set_timing: unknown timing register '%s'", tname));
        return;
      end
      tm.value[k] = value & timing_mask(k);
      if (k == TM_WL && tm.value[k] < 6) begin
        tb_info(name, $sformatf("WL programmed to %0d, below the minimum of 6", tm.value[k]));
      end
    endfunction

    // A write takes effect in the core at some cycle between the APB setup
    // phase and PREADY, so an interval that starts in between may use either
    // value. The lower one is kept until set_timing gives the new value.
    function void begin_timing_write(string tname, int unsigned value);
      int k = timing_index(tname);
      int unsigned masked;
      if (k < 0) begin
        err($sformatf("begin_timing_write: unknown timing register '%s'", tname));
        return;
      end
      masked = value & timing_mask(k);
      if (masked < tm.value[k]) tm.value[k] = masked;
    endfunction

    function int unsigned get_timing(string tname);
      int k = timing_index(tname);
      if (k < 0) return 0;
      return tm.value[k];
    endfunction

    // The device itself is not reset, only the timing copy follows the controller
    function void core_reset();
      tm.restore();
      mon.core_reset(armed);
    endfunction

    // First cycle out of the power-up reset
    function void arm(longint cycle);
      if (armed) return;
      armed = 1;
      for (int b = 0; b < NUM_BANKS; b++) last_ref[b] = 2 * cycle;
    endfunction

    // -------------------------------------------------------------------------
    // Backdoor
    // -------------------------------------------------------------------------
    function bit [22:0] key(bit [3:0] bank, bit [13:0] row, bit [4:0] col);
      return {bank, row, col};
    endfunction

    function bit [575:0] peek(bit [3:0] bank, bit [13:0] row, bit [4:0] col);
      bit [22:0] k = key(bank, row, col);
      if (mem.exists(k)) return mem[k];
      return '0;
    endfunction

    function void poke(bit [3:0] bank, bit [13:0] row, bit [4:0] col, bit [575:0] burst);
      mem[key(bank, row, col)] = burst;
    endfunction

    function bit [511:0] peek_data(bit [3:0] bank, bit [13:0] row, bit [4:0] col);
      return burst_data(peek(bank, row, col));
    endfunction

    function void poke_data(bit [3:0] bank, bit [13:0] row, bit [4:0] col, bit [511:0] data);
      poke(bank, row, col, secded_encode_burst(data));
    endfunction

    function void flip_bits(bit [3:0] bank, bit [13:0] row, bit [4:0] col, int bits[$]);
      bit [575:0] burst = peek(bank, row, col);
      foreach (bits[i]) begin
        if (bits[i] < 0 || bits[i] > 575) err($sformatf("flip_bits: bit %0d out of range", bits[i]));
        else burst[bits[i]] = ~burst[bits[i]];
      end
      poke(bank, row, col, burst);
    endfunction

    function bit is_open(int bank);
      return open[bank];
    endfunction

    function bit [13:0] open_row_of(int bank);
      return open_row[bank];
    endfunction

    // -------------------------------------------------------------------------
    // Interval checks
    // -------------------------------------------------------------------------
    function string where(longint t, cmd_e kind, int bank);
      return $sformatf("%s bank %0d at tck %0d (cycle %0d phase %0d)", kind.name(), bank, t, t / 2,
                       t % 2);
    endfunction

    function void need(longint t, longint due, string what, cmd_e kind, int bank);
      if (t < due) begin
        err($sformatf("%s: %s not met, expected tck >= %0d, %0d tCK early", where(t, kind, bank), what,
                      due, due - t));
      end
    endfunction

    function void need_bus(longint t, cmd_e kind, int bank, longint start);
      for (int i = 0; i < bus_start.size(); i++) begin
        if (start < bus_end[i] && bus_start[i] < start + 2) begin
          err($sformatf("%s: data bus [%0d,%0d) overlaps the burst of the command at tck %0d on [%0d,%0d)",
                        where(t, kind, bank), start, start + 2, bus_cmd[i], bus_start[i], bus_end[i]));
        end
      end
      bus_start.push_back(start);
      bus_end.push_back(start + 2);
      bus_cmd.push_back(t);
    endfunction

    function void prune(longint t);
      while (bus_end.size() != 0 && bus_end[0] <= t) begin
        void'(bus_start.pop_front());
        void'(bus_end.pop_front());
        void'(bus_cmd.pop_front());
      end
    endfunction

    // Conditions of a precharge with effect
    function void need_pre(longint t, cmd_e kind, int b);
      need(t, due_ras[b], "tRAS after ACT", kind, b);
      need(t, due_rtp[b], "tRTP after RD", kind, b);
      need(t, due_wr[b], "WL + 2 + tWR after WR", kind, b);
    endfunction

    function void close_bank(int b, longint at);
      open[b] = 0;
      ap_pending[b] = 0;
      if (at + tm.t(TM_RP) > due_rp[b]) due_rp[b] = at + tm.t(TM_RP);
    endfunction

    // -------------------------------------------------------------------------
    // One command; has_rdata is set for reads, with the burst the device drives
    // -------------------------------------------------------------------------
    function void command(longint t, cmd_e kind, bit [3:0] bank, bit [13:0] row, bit [4:0] col,
                          bit probe, output bit [575:0] rdata, output bit has_rdata);
      int b = bank;
      int g = bank[3:2];
      rdata = '0;
      has_rdata = 0;
      commands++;
      count[kind]++;
      prune(t);
      mon.t_ccds = tm.t(TM_CCDS);
      mon.observe(t, kind, bank, row, col);

      // Auto-precharge already done by now
      for (int i = 0; i < NUM_BANKS; i++) begin
        if (ap_pending[i] && ap_time[i] <= t) ap_pending[i] = 0;
      end

      case (kind)
        CMD_ACT: begin
          if (open[b]) begin
            err($sformatf("%s: bank already open with row %0d", where(t, kind, b), open_row[b]));
          end
          need(t, due_rp[b], "tRP after precharge", kind, b);
          need(t, due_rc[b], "tRC after ACT", kind, b);
          need(t, due_rfc[b], "tRFCpb after REFPB", kind, b);
          need(t, due_rrdl[g], "tRRDL in the bank group", kind, b);
          need(t, due_rrds, "tRRDS in the pseudo-channel", kind, b);
          if (faw_due.size() >= 4) need(t, faw_due[faw_due.size() - 4], "tFAW (fifth ACT)", kind, b);
          open[b] = 1;
          ap_pending[b] = 0;
          open_row[b] = row;
          act_time[b] = t;
          due_rcdrd[b] = t + tm.t(TM_RCDRD);
          due_rcdwr[b] = t + tm.t(TM_RCDWR);
          due_ras[b] = t + tm.t(TM_RAS);
          due_rc[b] = t + tm.t(TM_RC);
          due_rrdl[g] = t + tm.t(TM_RRDL);
          due_rrds = t + tm.t(TM_RRDS);
          faw_due.push_back(t + tm.t(TM_FAW));
          if (faw_due.size() > 4) void'(faw_due.pop_front());
        end

        CMD_RD, CMD_RDA, CMD_WR, CMD_WRA: begin
          bit is_read = (kind == CMD_RD || kind == CMD_RDA);
          bit [22:0] k = key(bank, open_row[b], col);
          if (!open[b]) begin
            err($sformatf("%s: bank is closed", where(t, kind, b)));
          end else if (row != open_row[b]) begin
            err($sformatf("%s: row field %0d, expected the open row %0d", where(t, kind, b), row,
                          open_row[b]));
          end
          need(t, due_rfc[b], "tRFCpb after REFPB", kind, b);
          need(t, due_ccdl[g], "tCCDL in the bank group", kind, b);
          need(t, due_ccds, "tCCDS in the pseudo-channel", kind, b);
          if (is_read) begin
            need(t, due_rcdrd[b], "tRCDRD after ACT", kind, b);
            need(t, due_wtr, "WL + 2 + tWTR after WR", kind, b);
            need_bus(t, kind, b, t + tm.t(TM_RL));
            if (t + tm.t(TM_RTP) > due_rtp[b]) due_rtp[b] = t + tm.t(TM_RTP);
            due_rtw = t + tm.t(TM_RTW);
            rdata = pattern_mode ? pattern_burst(pattern_seed) : (mem.exists(k) ? mem[k] : '0);
            has_rdata = 1;
          end else begin
            need(t, due_rcdwr[b], "tRCDWR after ACT", kind, b);
            need(t, due_rtw, "tRTW after RD", kind, b);
            need_bus(t, kind, b, t + tm.t(TM_WL));
            if (t + tm.t(TM_WL) + 2 + tm.t(TM_WR) > due_wr[b]) begin
              due_wr[b] = t + tm.t(TM_WL) + 2 + tm.t(TM_WR);
            end
            due_wtr = t + tm.t(TM_WL) + 2 + tm.t(TM_WTR);
            wr_due.push_back(t + tm.t(TM_WL));
            wr_issue_cycle.push_back(t / 2);
            wr_key.push_back(k);
          end
          due_ccdl[g] = t + tm.t(TM_CCDL);
          due_ccds = t + tm.t(TM_CCDS);
          if (trace) begin
            tb_info(name, $sformatf("%s bank %0d row %0d col %0d at cycle %0d phase %0d%s", kind.name(), b,
                                    open_row[b], col, t / 2, t % 2,
                                    is_read ? $sformatf(", word 7 %016h", rdata[72*7+:64]) : ""));
          end

          // Implied precharge
          if (open[b] && (kind == CMD_RDA || kind == CMD_WRA)) begin
            longint at = (kind == CMD_RDA) ? t + tm.t(TM_RTP)
                                           : t + tm.t(TM_WL) + 2 + tm.t(TM_WR);
            if (due_ras[b] > at) at = due_ras[b];
            close_bank(b, at);
            ap_pending[b] = 1;
            ap_time[b] = at;
          end
        end

        CMD_PRE: begin
          need(t, due_rfc[b], "tRFCpb after REFPB", kind, b);
          if (open[b]) begin
            need_pre(t, kind, b);
            close_bank(b, t);
          end
        end

        CMD_PREA: begin
          for (int i = 0; i < NUM_BANKS; i++) begin
            need(t, due_rfc[i], "tRFCpb after REFPB", kind, i);
            if (open[i] || ap_pending[i]) need_pre(t, kind, i);
            if (open[i]) close_bank(i, t);
          end
        end

        CMD_REFPB: begin
          if (open[b]) begin
            err($sformatf("%s: bank is open with row %0d", where(t, kind, b), open_row[b]));
          end
          need(t, due_rp[b], "tRP after precharge", kind, b);
          need(t, due_rfc[b], "tRFCpb after REFPB", kind, b);
          need(t, due_rrefd, "tRREFD after REFPB", kind, b);
          due_rfc[b] = t + tm.t(TM_RFCPB);
          due_rrefd = t + tm.t(TM_RREFD);
          last_ref[b] = t;
        end

        CMD_MRS: begin
          // The mode register is written with every bank idle
          for (int i = 0; i < NUM_BANKS; i++) begin
            if (open[i]) err($sformatf("%s: bank %0d is open", where(t, kind, b), i));
            need(t, due_rp[i], $sformatf("tRP of bank %0d after precharge", i), kind, b);
            need(t, due_rfc[i], $sformatf("tRFCpb of bank %0d after REFPB", i), kind, b);
          end
          if (bank == 4'd15) begin
            pattern_mode = row[0];
            pattern_seed = row[13:1];
          end
        end

        default: begin
          err($sformatf("tck %0d: undefined command kind %0d on bank %0d", t, kind, b));
        end
      endcase
    endfunction

    // -------------------------------------------------------------------------
    // Write data at tck t (mask bit set = word not written)
    // -------------------------------------------------------------------------
    function void write_data(longint t, bit [575:0] data, bit [7:0] mask);
      int found = -1;
      foreach (wr_due[i]) begin
        if (wr_due[i] == t) found = i;
      end
      if (found < 0) begin
        string near = "";
        foreach (wr_due[i]) begin
          if (wr_due[i] / 2 == t / 2) near = $sformatf(", a WR expects its data at tck %0d (phase %0d)",
                                                      wr_due[i], wr_due[i] % 2);
        end
        err($sformatf("write data at tck %0d (cycle %0d phase %0d) matches no WR issued WL = %0d earlier%s",
                      t, t / 2, t % 2, tm.value[TM_WL], near));
        return;
      end
      begin
        bit [22:0] k = wr_key[found];
        bit [575:0] burst = mem.exists(k) ? mem[k] : '0;
        for (int w = 0; w < NUM_WORDS; w++) begin
          if (!mask[w]) burst[72*w+:72] = data[72*w+:72];
        end
        mem[k] = burst;
        if (trace) begin
          tb_info(name, $sformatf("write data bank %0d row %0d col %0d at cycle %0d, mask %08b, word 7 %016h",
                                  k[22:19], k[18:5], k[4:0], t / 2, mask, burst[72*7+:64]));
        end
        wr_due.delete(found);
        wr_issue_cycle.delete(found);
        wr_key.delete(found);
      end
    endfunction

    // -------------------------------------------------------------------------
    // End of a cycle: missing write data and refresh deadlines
    // -------------------------------------------------------------------------
    function void tick(longint cycle, bit rst_now);
      if (rst_now) last_rst_cycle = cycle;
      for (int i = wr_due.size() - 1; i >= 0; i--) begin
        if (wr_due[i] <= 2 * cycle + 1) begin
          // A write cut by a core reset leaves its block undefined: the DRAM
          // stores whatever the PHY drives, so the block gets random bits
          if (last_rst_cycle >= wr_issue_cycle[i]) begin
            bit [575:0] junk;
            for (int j = 0; j < 18; j++) junk[32*j+:32] = $urandom();
            mem[wr_key[i]] = junk;
            if (trace) begin
              tb_info(name, $sformatf("write to bank %0d row %0d col %0d cut by the core reset", wr_key[i][22:19],
                                      wr_key[i][18:5], wr_key[i][4:0]));
            end
          end
          if (last_rst_cycle < wr_issue_cycle[i]) begin
            err($sformatf("WR at cycle %0d to bank %0d row %0d col %0d: no write data at tck %0d (cycle %0d phase %0d)",
                          wr_issue_cycle[i], wr_key[i][22:19], wr_key[i][18:5], wr_key[i][4:0], wr_due[i],
                          wr_due[i] / 2, wr_due[i] % 2));
          end
          wr_due.delete(i);
          wr_issue_cycle.delete(i);
          wr_key.delete(i);
        end
      end

      if (refresh_check && armed && cycle - last_ref_check >= 64) begin
        longint limit = 32 * tm.t(TM_REFIPB);
        last_ref_check = cycle;
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (2 * cycle - last_ref[b] > limit) begin
            err($sformatf("bank %0d: no REFPB since tck %0d, deadline of 32 x tREFIpb = %0d tCK passed at tck %0d",
                          b, last_ref[b], limit, 2 * cycle));
            last_ref[b] = 2 * cycle;
          end
        end
      end
    endfunction

    function string summary();
      return $sformatf("%0d commands: ACT %0d PRE %0d PREA %0d RD %0d RDA %0d WR %0d WRA %0d REFPB %0d MRS %0d",
                       commands, count_of(CMD_ACT), count_of(CMD_PRE), count_of(CMD_PREA), count_of(CMD_RD),
                       count_of(CMD_RDA), count_of(CMD_WR), count_of(CMD_WRA), count_of(CMD_REFPB),
                       count_of(CMD_MRS));
    endfunction

    function longint count_of(cmd_e kind);
      return count.exists(kind) ? count[kind] : 0;
    endfunction

    function void final_check();
      tb_info(name, summary());
      tb_info(name, mon.summary());
      if (wr_due.size() != 0) begin
        err($sformatf("end of test with %0d writes still waiting for their data", wr_due.size()));
      end
    endfunction
  endclass

  // ===========================================================================
  // PHY model, one pseudo-channel
  // ===========================================================================
  `include "cou_phy_model.svh"

  // ===========================================================================
  // Environment
  // ===========================================================================
  class cou_env;
    virtual cou_sys_if    sys;
    virtual cou_phyctl_if ctl;
    cou_axi_bfm           port[NUM_PORTS];
    cou_apb_bfm           apb;
    cou_dram_model        dram[NUM_PC];
    cou_phy_model         phy[NUM_PC];
    cou_observer_list     observers;

    longint               cycle;
    longint               watchdog_at = 1_000_000;
    longint               progress_timeout = 20000;
    longint               last_progress;
    longint               last_responses;

    // Core reset sequencing, done by the cycle loop
    int                   core_reset_left = 16;
    bit                   core_reset_busy = 1;
    bit                   apb_low_in_reset;
    bit                   armed;
    bit                   started;

    function new(virtual cou_sys_if sys, virtual cou_axi_if a0, virtual cou_axi_if a1,
                 virtual cou_axi_if a2, virtual cou_axi_if a3, virtual cou_apb_if apb_vif,
                 virtual cou_phy_bus_if p0, virtual cou_phy_bus_if p1, virtual cou_phyctl_if ctl);
      this.sys = sys;
      this.ctl = ctl;
      observers = new();
      port[0] = new(0, a0, observers);
      port[1] = new(1, a1, observers);
      port[2] = new(2, a2, observers);
      port[3] = new(3, a3, observers);
      apb = new(apb_vif);
      for (int pc = 0; pc < NUM_PC; pc++) dram[pc] = new(pc);
      phy[0] = new(0, p0, dram[0]);
      phy[1] = new(1, p1, dram[1]);
    endfunction

    // -------------------------------------------------------------------------
    // Test side
    // -------------------------------------------------------------------------
    function void error(string msg);
      tb_error("test", msg);
    endfunction

    function void info(string msg);
      tb_info("test", msg);
    endfunction

    function int errors();
      return tb_error_count;
    endfunction

    function void add_observer(cou_axi_observer o);
      observers.list.push_back(o);
    endfunction

    function void set_watchdog(longint max_cycles);
      watchdog_at = cycle + max_cycles;
    endfunction

    function void set_progress_timeout(longint n);
      progress_timeout = n;
    endfunction

    function void set_timing(string name, int unsigned value);
      foreach (dram[pc]) dram[pc].set_timing(name, value);
    endfunction

    task program_timing(string name, int unsigned value);
      int k = timing_index(name);
      bit slverr;
      if (k < 0) begin
        error($sformatf("program_timing: unknown timing register '%s'", name));
        return;
      end
      foreach (dram[pc]) dram[pc].begin_timing_write(name, value);
      apb.write(timing_addr(k), value, slverr);
      if (slverr) error($sformatf("program_timing: write of %s got PSLVERR", name));
      set_timing(name, value);
    endtask

    function void set_pclk_period(int unsigned ps);
      sys.pclk_ps = ps;
    endfunction

    task wait_cycles(longint n);
      repeat (n) @(posedge sys.clk);
    endtask

    task core_reset(int cycles);
      while (core_reset_busy) @(posedge sys.clk);
      core_reset_left = (cycles < 1) ? 1 : cycles;
      core_reset_busy = 1;
      while (core_reset_busy) @(posedge sys.clk);
    endtask

    task apb_reset(int cycles);
      @(posedge sys.pclk);
      sys.prst_n <= 0;
      repeat ((cycles < 1) ? 1 : cycles) @(posedge sys.pclk);
      sys.prst_n <= 1;
    endtask

    // -------------------------------------------------------------------------
    // Start: defined inputs, power-up reset of both domains, cycle loop
    // -------------------------------------------------------------------------
    task start();
      foreach (port[p]) port[p].init();
      apb.init();
      foreach (phy[pc]) phy[pc].init();
      sys.rst_n = 0;
      sys.prst_n = 0;
      started = 1;
      fork
        run_cycles();
        begin
          repeat (4) @(posedge sys.pclk);
          sys.prst_n <= 1;
        end
      join_none
      while (core_reset_busy || !sys.prst_n) @(posedge sys.clk);
    endtask

    task run_cycles();
      forever begin
        bit rst_now;
        bit rst_next;
        @(posedge sys.clk);
        rst_now = !sys.rst_n;
        rst_next = (core_reset_left > 0);
        if (rst_next) core_reset_left--;
        if (rst_now && !sys.prst_n) apb_low_in_reset = 1;

        // Models sample the cycle that just ended
        foreach (phy[pc]) phy[pc].step(cycle, armed, rst_now);
        if (armed && ctl.valid) phy[ctl.pc].apply_ctl(ctl.sel, ctl.index, ctl.value, cycle);
        foreach (port[p]) port[p].step(cycle, rst_now, rst_next);

        // Reset edges
        if (rst_next && !rst_now) begin
          apb_low_in_reset = !sys.prst_n;
          foreach (observers.list[i]) observers.list[i].core_reset(cycle + 1);
          if (armed) tb_info("env", $sformatf("core reset from cycle %0d", cycle + 1));
        end
        if (!rst_next && rst_now) begin
          // Timing defaults return here, so a command on the bus in the first
          // reset cycle is still checked against the programmed values
          foreach (dram[pc]) dram[pc].core_reset();
          if (armed) begin
            foreach (phy[pc]) phy[pc].reset_released(cycle + 1, !apb_low_in_reset);
            tb_info("env", $sformatf("core reset released, first cycle %0d", cycle + 1));
          end else begin
            foreach (dram[pc]) dram[pc].arm(cycle + 1);
          end
          armed = 1;
          core_reset_busy = 0;
        end
        sys.rst_n <= !rst_next;

        watch();
        cycle++;
      end
    endtask

    function void watch();
      longint responses = 0;
      int pending = 0;
      foreach (port[p]) begin
        responses += port[p].responses;
        pending += port[p].busy();
      end
      if (responses != last_responses || pending == 0) last_progress = cycle;
      last_responses = responses;
      if (cycle - last_progress > progress_timeout) begin
        tb_error("env", $sformatf("cycle %0d: no R or B for %0d cycles with %0d bursts pending", cycle,
                                  progress_timeout, pending));
        $fatal(1, "TEST FAILED: progress watchdog");
      end
      if (cycle >= watchdog_at) begin
        tb_error("env", $sformatf("cycle watchdog expired at cycle %0d", cycle));
        $fatal(1, "TEST FAILED: cycle watchdog");
      end
    endfunction

    function void final_check();
      foreach (port[p]) port[p].final_check();
      foreach (phy[pc]) phy[pc].final_check();
      foreach (dram[pc]) dram[pc].final_check();
      foreach (observers.list[i]) observers.list[i].final_check();
    endfunction
  endclass

endpackage
