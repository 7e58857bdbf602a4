// =============================================================================
// tb_axi_port.sv : unit testbench of one AXI port against its model
// =============================================================================

module tb_axi_port;
  import cou_pkg::*;
  import tb_axi_port_model_pkg::*;

  localparam int PORT = 2;
  localparam int WATCHDOG = 400000;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  logic                        awvalid;
  logic                        awready;
  axi_id_t                     awid;
  axi_addr_t                   awaddr;
  logic       [           7:0] awlen;
  logic       [           2:0] awsize;
  logic       [           1:0] awburst;
  logic       [AXI_USER_W-1:0] awuser;
  logic                        wvalid;
  logic                        wready;
  axi_data_t                   wdata;
  axi_strb_t                   wstrb;
  logic                        wlast;
  logic                        bvalid;
  logic                        bready;
  axi_id_t                     bid;
  logic       [           1:0] bresp;
  logic                        arvalid;
  logic                        arready;
  axi_id_t                     arid;
  axi_addr_t                   araddr;
  logic       [           7:0] arlen;
  logic       [           2:0] arsize;
  logic       [           1:0] arburst;
  logic       [AXI_USER_W-1:0] aruser;
  logic                        rvalid;
  logic                        rready;
  axi_id_t                     rid;
  axi_data_t                   rdata;
  logic       [           1:0] rresp;
  logic                        rlast;
  partition_t                  partition;
  logic       [    NUM_PC-1:0] req_valid;
  req_t       [    NUM_PC-1:0] req;
  logic       [    NUM_PC-1:0] req_grant;
  logic       [    NUM_PC-1:0] grant_en;
  logic       [    NUM_PC-1:0] wb_valid;
  wb_slot_t   [    NUM_PC-1:0] wb_slot;
  axi_data_t  [    NUM_PC-1:0] wb_data;
  axi_strb_t  [    NUM_PC-1:0] wb_strb;
  logic       [    NUM_PC-1:0] wb_ready;
  logic       [    NUM_PC-1:0] wb_free_valid;
  wb_slot_t   [    NUM_PC-1:0] wb_free_slot;
  logic       [    NUM_PC-1:0] rb_valid;
  rb_slot_t   [    NUM_PC-1:0] rb_slot;
  axi_data_t  [    NUM_PC-1:0] rb_data;
  logic       [    NUM_PC-1:0] rb_err;
  logic                        stat_rd_first;
  logic       [     LAT_W-1:0] stat_rd_lat;
  logic       [    NUM_PC-1:0] rd_start_valid;
  port_t      [    NUM_PC-1:0] rd_start_port;
  burst_t     [    NUM_PC-1:0] rd_start_burst;
  logic       [    NUM_PC-1:0] rsv_ok;
  logic       [    NUM_PC-1:0] promote;
  logic       [    NUM_PC-1:0] start_cand;
  logic       [    NUM_PC-1:0] start_go;
  burst_t     [    NUM_PC-1:0] start_go_burst;
  logic       [    NUM_PC-1:0] start_other;
  burst_t     [    NUM_PC-1:0] start_cand_burst;
  burst_t     [    NUM_PC-1:0] start_other_burst;
  logic       [    NUM_PC-1:0] parked;
  logic       [    NUM_PC-1:0] [NUM_PORTS-1:0] parked_all;
  logic       [    NUM_PC-1:0] [NUM_PORTS-1:0] parked_others;

  assign req_grant = req_valid & grant_en;

  // Row-start stub in place of the row generators: the oldest admitted RD_row
  // of the port on a pseudo-channel is chosen only while the port shows
  // rsv_ok there, and its start is reported in the next cycle, as the row
  // generator does. Starts of other ports' rows are driven now and then.
  for (genvar pc = 0; pc < NUM_PC; pc++) begin : g_start
    assign rd_start_valid[pc] = start_go[pc] || start_other[pc];
    assign rd_start_port[pc]  = start_other[pc] ? port_t'((PORT + 1) % NUM_PORTS) : port_t'(PORT);
    assign rd_start_burst[pc] = start_other[pc] ? start_other_burst[pc] : start_go_burst[pc];

    // Parked rows of the other ports come from the stub
    always_comb begin
      parked_all[pc]       = parked_others[pc];
      parked_all[pc][PORT] = parked[pc];
    end
  end

  cou_axi_port #(
      .PORT(PORT)
  ) u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_awvalid      (awvalid),
      .o_awready      (awready),
      .i_awid         (awid),
      .i_awaddr       (awaddr),
      .i_awlen        (awlen),
      .i_awsize       (awsize),
      .i_awburst      (awburst),
      .i_awuser       (awuser),
      .i_wvalid       (wvalid),
      .o_wready       (wready),
      .i_wdata        (wdata),
      .i_wstrb        (wstrb),
      .i_wlast        (wlast),
      .o_bvalid       (bvalid),
      .i_bready       (bready),
      .o_bid          (bid),
      .o_bresp        (bresp),
      .i_arvalid      (arvalid),
      .o_arready      (arready),
      .i_arid         (arid),
      .i_araddr       (araddr),
      .i_arlen        (arlen),
      .i_arsize       (arsize),
      .i_arburst      (arburst),
      .i_aruser       (aruser),
      .o_rvalid       (rvalid),
      .i_rready       (rready),
      .o_rid          (rid),
      .o_rdata        (rdata),
      .o_rresp        (rresp),
      .o_rlast        (rlast),
      .i_partition    (partition),
      .o_req_valid    (req_valid),
      .o_req          (req),
      .i_req_grant    (req_grant),
      .i_rd_start_valid(rd_start_valid),
      .i_rd_start_port(rd_start_port),
      .i_rd_start_burst(rd_start_burst),
      .o_rsv_ok       (rsv_ok),
      .o_promote      (promote),
      .i_parked       (parked_all),
      .o_parked       (parked),
      .o_wb_valid     (wb_valid),
      .o_wb_slot      (wb_slot),
      .o_wb_data      (wb_data),
      .o_wb_strb      (wb_strb),
      .i_wb_ready     (wb_ready),
      .i_wb_free_valid(wb_free_valid),
      .i_wb_free_slot (wb_free_slot),
      .i_rb_valid     (rb_valid),
      .i_rb_slot      (rb_slot),
      .i_rb_data      (rb_data),
      .i_rb_err       (rb_err),
      .o_stat_rd_first(stat_rd_first),
      .o_stat_rd_lat  (stat_rd_lat)
  );

  // ===========================================================================
  // Test knobs
  // ===========================================================================
  string         test_name;
  int            n_rd = 200;
  int            n_wr = 200;
  int            w_incr = 60;
  int            w_wrap = 20;
  int            w_fixed = 20;
  int            p_row = 0;
  int            p_hint = 0;
  int            p_narrow = 30;
  int            p_long = 10;
  int            beat_cap = 16;
  int            p_partial = 20;
  int            p_special = 0;
  int            p_maint = 0;
  int            id_max = 7;
  int            p_arv = 70;
  int            p_awv = 70;
  int            p_wv = 70;
  int            p_rready = 70;
  int            p_bready = 70;
  int            p_grant = 50;
  int            p_ret = 40;
  int            p_free = 40;
  int            p_wbr = 70;
  int            p_rerr = 3;
  int            n_resets = 0;
  longint        lat_max = 0;
  int            hold_ret = 0;
  bit            full_rate = 0;
  bit            r_stream = 0;
  int            p_page = 0;
  bit            debug = 0;
  bit     [15:0] part_reg = 16'hF003;
  int            p_start = 50;
  int            p_other = 5;
  int            hold_r_cycles = 0;
  int            min_bypass = 0;
  int            min_promote = 0;
  int            min_parked = 0;
  int            min_id_wait = 0;
  int            min_early = 0;
  int            p_opark = 0;
  int            min_park_full = 0;

  function automatic int chance(int percent);
    return int'(($urandom % 100) < percent);
  endfunction

  function automatic bit [511:0] rand_data();
    bit [511:0] d;
    for (int i = 0; i < 16; i++) d[32*i+:32] = $urandom;
    return d;
  endfunction

  function automatic bit [63:0] rand_mask();
    return {$urandom, $urandom};
  endfunction

  // ===========================================================================
  // Burst generation
  // ===========================================================================
  int uid_next = 0;

  function automatic bit [29:0] rand_addr();
    bit [29:0] a;
    a = 30'($urandom);
    if (a[29:13] == '1) a[29] = 1'b0;
    return a;
  endfunction

  function automatic int pick_beats(int max_beats);
    int r;
    int cap;
    r = $urandom % 100;
    if (r < p_long) cap = max_beats;
    else if (r < 50) cap = 4;
    else cap = beat_cap;
    if (cap > max_beats) cap = max_beats;
    return 1 + ($urandom % cap);
  endfunction

  function automatic tb_burst gen_burst(bit is_write);
    tb_burst        b;
    int             kind;
    int             size;
    int             len;
    bit             user;
    bit      [29:0] addr;
    int             bytes;
    int             r;

    user = 1'(chance(p_hint));
    size = chance(p_narrow) ? int'($urandom % 6) : 6;
    bytes = 1 << size;
    r = $urandom % (w_incr + w_wrap + w_fixed);
    kind = (r < w_incr) ? 1 : (r < w_incr + w_wrap) ? 2 : 0;
    addr = rand_addr();
    if ((p_page != 0) && chance(p_page)) addr[11:0] = '0;

    case (kind)
      1: begin
        int max_beats;
        max_beats = (PAGE - ((addr % PAGE) / bytes) * bytes) / bytes;
        if (max_beats > 256) max_beats = 256;
        len = pick_beats(max_beats) - 1;
      end
      2: begin
        len  = (2 << ($urandom % 4)) - 1;
        addr = (addr / bytes) * bytes;
      end
      default: len = $urandom % 16;
    endcase

    // Row requests
    if (chance(p_row)) begin
      kind = 1;
      size = 6;
      len = 63;
      user = 1'b1;
      addr[11:0] = '0;
    end

    // Firewall, maintenance and illegal bursts
    if (chance(p_special)) begin
      case (chance(
          p_maint
      ) ? 0 : int'($urandom % 7))
        0: addr[29:13] = '1;
        1: begin
          kind = 1;
          size = 6;
          addr[11:6] = 6'h3F;
          len = 1 + ($urandom % 8);
        end
        2: begin
          kind = 2;
          len  = 2;
        end
        3: begin
          kind = 2;
          size = 2;
          len = 3;
          addr[1:0] = 2'd1 + 2'($urandom % 3);
        end
        4: begin
          kind = 0;
          len  = 16 + ($urandom % 16);
        end
        5: begin
          size = 7;
          kind = 1;
          len = $urandom % 4;
          addr[11:0] = '0;
        end
        default: begin
          kind = 3;
          len  = $urandom % 4;
        end
      endcase
    end

    b = new(uid_next, is_write, int'($urandom % (id_max + 1)), addr, len, size, kind, user);
    uid_next++;
    b.firewall(part_reg);

    if (is_write) begin
      b.wdata = new[len + 1];
      b.wstrb = new[len + 1];
      for (int i = 0; i <= len; i++) begin
        b.wdata[i] = rand_data();
        b.wstrb[i] = b.lanes(i) & (chance(p_partial) ? rand_mask() : '1);
      end
      b.merge();
    end
    return b;
  endfunction

  // ===========================================================================
  // Model state
  // ===========================================================================
  tb_burst ar_q               [ $];
  tb_burst aw_q               [ $];
  tb_burst next_ar_q          [ $];
  tb_burst next_aw_q          [ $];
  tb_burst aw_skid_q          [ $];
  tb_burst w_q_burst          [ $];
  int      w_q_beat           [ $];
  tb_burst r_by_id            [64] [ $];
  tb_burst b_by_id            [64] [ $];
  tb_piece exp_rd             [ 2] [ $];
  tb_piece exp_wb             [ 2] [ $];
  tb_piece exp_wr             [ 2] [ $];
  tb_piece pending_rb         [ 2] [ $];
  tb_burst rows_waiting       [ 2] [ $];
  int      pending_free       [ 2] [ $];
  bit      wb_busy            [ 2] [64];
  int      rb_next            [ 2];
  int      wb_next            [ 2];

  tb_burst cur_ar;
  tb_burst cur_aw;
  tb_burst cur_w;
  int      cur_w_beat;
  tb_burst r_open;
  int      r_beat;

  longint  cycle = 0;
  int      total_rd = 0;
  int      total_wr = 0;
  int      rd_done = 0;
  int      wr_done = 0;
  int      errors = 0;
  int      rst_req = 0;
  bit      in_reset = 0;
  bit      force_first = 0;
  int      stat_rd_err = 0;
  int      stat_wr_err = 0;
  int      stat_rows = 0;
  int      row_requests = 0;
  int      row_demoted = 0;
  int      min_row_requests = 0;
  int      min_row_demoted = 0;

  // Reservation rules
  int      bypasses = 0;
  int      promote_cycles = 0;
  int      parked_cycles = 0;
  int      rows_started = 0;
  int      id_wait_cycles = 0;
  int      early_data = 0;
  int      park_full_rows = 0;
  bit      parked_prev       [2];
  bit      park_full_prev    [2];
  bit      row_grant_prev    [2];
  int      rsv_low_run       [2];
  bit      promote_due       [2];

  // Full-rate check
  bit      hold_r = 0;
  longint  r_first_cycle = -1;
  longint  r_last_cycle = -1;
  int      r_beats_seen = 0;

  // Stream check: a beat whose data was back RB_SETTLE cycles before the
  // previous beat of its burst must follow that beat at once. The allowance
  // covers the write into the return buffer and the read out of it.
  localparam int RB_SETTLE = 2;
  tb_piece rb_sent           [2];
  longint  r_prev_cycle = -1;
  int      stream_pairs = 0;
  longint  stream_cycles = 0;
  int      stream_gaps = 0;
  int      ready_pairs = 0;

  function automatic void fail(string msg);
    $error("[%0d] %s", cycle, msg);
    errors++;
    if (errors > 10) $fatal(1, "too many errors");
  endfunction

  function automatic void flush();
    ar_q.delete();
    aw_q.delete();
    aw_skid_q.delete();
    w_q_burst.delete();
    w_q_beat.delete();
    for (int i = 0; i < 64; i++) begin
      r_by_id[i].delete();
      b_by_id[i].delete();
    end
    for (int pc = 0; pc < 2; pc++) begin
      exp_rd[pc].delete();
      exp_wb[pc].delete();
      exp_wr[pc].delete();
      pending_rb[pc].delete();
      rows_waiting[pc].delete();
      rsv_low_run[pc] = 0;
      promote_due[pc] = 0;
      parked_prev[pc] = 0;
      park_full_prev[pc] = 0;
      row_grant_prev[pc] = 0;
      pending_free[pc].delete();
      for (int s = 0; s < 64; s++) wb_busy[pc][s] = 0;
      rb_next[pc] = 0;
      wb_next[pc] = 0;
    end
    cur_ar = null;
    cur_aw = null;
    cur_w = null;
    r_open = null;
    rd_done = 0;
    wr_done = 0;
    ar_q = next_ar_q;
    aw_q = next_aw_q;
    total_rd = next_ar_q.size();
    total_wr = next_aw_q.size();
    next_ar_q.delete();
    next_aw_q.delete();
  endfunction

  // ===========================================================================
  // Monitors
  // ===========================================================================
  function automatic void on_ar(tb_burst b);
    b.accepted = 1;
    b.accept_cycle = cycle;
    r_by_id[b.id].push_back(b);
    if (b.error) stat_rd_err++;
    if (b.row) stat_rows++;
    foreach (b.pieces[k]) begin
      b.pieces[k].slot = rb_next[b.pc];
      rb_next[b.pc] = (rb_next[b.pc] + 1) % RB_SLOTS;
      exp_rd[b.pc].push_back(b.pieces[k]);
    end
  endfunction

  function automatic void on_aw(tb_burst b);
    if (debug)
      $display(
          "[%0d] AW uid %0d id %0d addr %h len %0d size %0d kind %0d row %0d err %0d pieces %0d pc %0d",
          cycle,
          b.uid,
          b.id,
          b.addr,
          b.len,
          b.size,
          b.kind,
          b.row,
          b.error,
          b.pieces.size(),
          b.pc
      );
    b.accepted = 1;
    b_by_id[b.id].push_back(b);
    if (b.error) stat_wr_err++;
    if (b.row) stat_rows++;
    aw_skid_q.push_back(b);
  endfunction

  // The port takes an AW into its skid buffer at the handshake and allocates
  // its write-buffer slots when the AW leaves the buffer, so the slots are
  // checked and modelled at that point, in AW order.
  function automatic void on_aw_alloc();
    tb_burst b;
    if (aw_skid_q.size() == 0) begin
      fail("write-buffer allocation without a waiting AW");
      return;
    end
    b = aw_skid_q.pop_front();
    foreach (b.pieces[k]) begin
      int off;
      off = wb_next[b.pc];
      if (wb_busy[b.pc][off])
        fail($sformatf("AW uid %0d accepted while slot %0d busy", b.uid, off));
      wb_busy[b.pc][off] = 1;
      b.pieces[k].slot = PORT * WB_PORT_SLOTS + off;
      wb_next[b.pc] = (off + 1) % WB_PORT_SLOTS;
      exp_wb[b.pc].push_back(b.pieces[k]);
      exp_wr[b.pc].push_back(b.pieces[k]);
    end
  endfunction

  function automatic void on_w(tb_burst b, int beat);
    if (!b.accepted) fail($sformatf("W beat of uid %0d taken before its AW", b.uid));
    if (wlast != (beat == b.len)) fail($sformatf("WLAST mismatch uid %0d", b.uid));
    if (beat == b.len) b.wlast_done = 1;
  endfunction

  function automatic void on_wb(int pc);
    tb_piece p;
    if (exp_wb[pc].size() == 0) begin
      fail($sformatf("unexpected write-buffer write on pc %0d", pc));
      return;
    end
    p = exp_wb[pc].pop_front();
    if (debug)
      $display(
          "[%0d] wb pc %0d slot %0d uid %0d piece %0d", cycle, pc, wb_slot[pc], p.burst.uid, p.index
      );
    if (int'(wb_slot[pc]) != p.slot)
      fail($sformatf("wb slot %0d, expected %0d", wb_slot[pc], p.slot));
    if (wb_strb[pc] != p.strb)
      fail($sformatf("wb strobes of uid %0d piece %0d", p.burst.uid, p.index));
    for (int b = 0; b < 64; b++) begin
      if (p.strb[b] && (wb_data[pc][8*b+:8] != p.data[8*b+:8])) begin
        fail($sformatf("wb data byte %0d of uid %0d piece %0d", b, p.burst.uid, p.index));
        break;
      end
    end
    p.written = 1;
    p.burst.written++;
  endfunction

  // A row write goes as one row request only when no word of it is partially
  // strobed, and is demoted to its column pieces otherwise.
  function automatic bit expect_row(tb_burst b);
    if (!b.row || b.error) return 0;
    if (!b.is_write) return 1;
    foreach (b.pieces[k]) begin
      if (b.pieces[k].word_partial() != '0) return 0;
    end
    return 1;
  endfunction

  function automatic void on_grant(int pc);
    tb_piece p;
    req_t    r;
    bit      row;
    r = req[pc];
    if (debug)
      $display(
          "[%0d] grant pc %0d write %0d row %0d slot %0d burst %0d",
          cycle,
          pc,
          r.write,
          r.row,
          r.slot,
          r.burst
      );
    if (r.probe) fail("probe set on a client request");
    if (r.write) begin
      if (exp_wr[pc].size() == 0) begin
        fail($sformatf("unexpected write request on pc %0d", pc));
        return;
      end
      p = exp_wr[pc].pop_front();
      if (!p.written)
        fail($sformatf("write piece uid %0d/%0d admitted before its data", p.burst.uid, p.index));
      if (p.burst.row && p.burst.written != ROW_BEATS) begin
        fail($sformatf("row write uid %0d offered before all beats were buffered", p.burst.uid));
      end
      if (int'(r.slot) != p.slot) fail($sformatf("write slot %0d, expected %0d", r.slot, p.slot));
      row = expect_row(p.burst) && (p.index == 0);
      if (r.row != row) begin
        fail($sformatf("uid %0d piece %0d: row %0d, expected %0d", p.burst.uid, p.index, r.row,
                       row));
      end
      if (p.burst.row && !row && (p.index == 0)) row_demoted++;
      if (r.row) begin
        if (r.word_en != '1 || r.word_partial != '0) begin
          fail($sformatf("word masks of row write uid %0d", p.burst.uid));
        end
      end else if (r.word_en != p.word_en() || r.word_partial != p.word_partial()) begin
        fail($sformatf("word masks of uid %0d piece %0d", p.burst.uid, p.index));
      end
      p.burst.granted++;
      pending_free[pc].push_back(p.slot);
      if (r.row) take_row_rest(pc, p, 1);
    end else begin
      if (exp_rd[pc].size() == 0) begin
        fail($sformatf("unexpected read request on pc %0d", pc));
        return;
      end
      p = exp_rd[pc].pop_front();
      if (int'(r.slot) != p.slot) fail($sformatf("read slot %0d, expected %0d", r.slot, p.slot));
      row = expect_row(p.burst) && (p.index == 0);
      if (r.row != row) begin
        fail($sformatf("uid %0d piece %0d: row %0d, expected %0d", p.burst.uid, p.index, r.row,
                       row));
      end
      check_read_order(pc, p.burst, r.row);
      p.burst.granted++;
      if (!r.row && (p.index > 0) && p.burst.all_granted() && p.burst.pieces[0].returned) begin
        early_data++;
      end
      if (r.row) begin
        p.burst.dut_burst = int'(r.burst);
        rows_waiting[pc].push_back(p.burst);
        take_row_rest(pc, p, 0);
      end else begin
        pending_rb[pc].push_back(p);
      end
    end
    if (r.row) row_requests++;
    if (r.bank != p.bank() || r.row_addr != p.row() || r.col != p.col()) begin
      fail($sformatf(
           "address of uid %0d piece %0d: bank %0d row %0d col %0d",
           p.burst.uid,
           p.index,
           r.bank,
           r.row_addr,
           r.col
           ));
    end
  endfunction

  // The other 63 pieces of a row request, admitted with its first. Their
  // slots follow the first one in order, modulo the ring.
  function automatic void take_row_rest(int pc, tb_piece first, bit is_write);
    tb_piece p;
    for (int k = 1; k < ROW_BEATS; k++) begin
      if ((is_write ? exp_wr[pc].size() : exp_rd[pc].size()) == 0) begin
        fail($sformatf("row request uid %0d with %0d pieces expected", first.burst.uid, k));
        return;
      end
      p = is_write ? exp_wr[pc].pop_front() : exp_rd[pc].pop_front();
      if (p.burst != first.burst || p.index != k) begin
        fail($sformatf("row request uid %0d: piece %0d of uid %0d next in the queue",
                       first.burst.uid, p.index, p.burst.uid));
      end
      if (is_write) begin
        if (p.slot != PORT * WB_PORT_SLOTS + ((first.slot + k) % WB_PORT_SLOTS)) begin
          fail($sformatf("row write uid %0d slot %0d of piece %0d", first.burst.uid, p.slot, k));
        end
        p.burst.granted++;
        pending_free[pc].push_back(p.slot);
      end else begin
        if (p.slot != (first.slot + k) % RB_SLOTS) begin
          fail($sformatf("row read uid %0d slot %0d of piece %0d", first.burst.uid, p.slot, k));
        end
        p.burst.granted++;
      end
    end
  endfunction

  // Reads of one ID are admitted in AR order across both pseudo-channels. A
  // column read passes an admitted RD_row of the port on its pseudo-channel
  // that has not started only if no older read of its ID is unstarted. A
  // RD_row is admitted only while every admitted RD_row of the port on that
  // pseudo-channel that has not started could start.
  function automatic void check_read_order(int pc, tb_burst b, bit is_row);
    foreach (r_by_id[b.id][k]) begin
      tb_burst older;
      older = r_by_id[b.id][k];
      if (older == b) break;
      if (!older.all_granted()) begin
        fail($sformatf("uid %0d admitted ahead of the older uid %0d of ID %0d", b.uid, older.uid,
                       b.id));
      end
      if (!is_row && (rows_waiting[pc].size() > 0) && !older.started()) begin
        fail($sformatf("uid %0d passed a RD_row on pc %0d with the older uid %0d of its ID unstarted",
                       b.uid, pc, older.uid));
      end
    end
    if (!is_row && (rows_waiting[pc].size() > 0) && (b.granted == 0)) bypasses++;
    if (is_row && (rows_waiting[pc].size() > 0) && (rsv_low_run[pc] >= 3)) begin
      fail($sformatf("RD_row uid %0d admitted on pc %0d behind a row that cannot start", b.uid, pc));
    end
  endfunction

  // RD_row chosen by the stub
  function automatic void on_row_start(int pc);
    tb_burst b;
    if (rows_waiting[pc].size() == 0) begin
      fail($sformatf("row start on pc %0d with no row waiting", pc));
      return;
    end
    b = rows_waiting[pc].pop_front();
    if (int'(rd_start_burst[pc]) != b.dut_burst) begin
      fail($sformatf("row start of burst %0d, expected %0d (uid %0d)", rd_start_burst[pc],
                     b.dut_burst, b.uid));
    end
    b.row_started = 1;
    rows_started++;
    foreach (b.pieces[k]) pending_rb[pc].push_back(b.pieces[k]);
  endfunction

  // Promotion for a column read at either head whose ID has an older RD_row
  // that has not started, on the pseudo-channel of the oldest such row, one
  // cycle after the head shows it, and the parked-row limit: a
  // pseudo-channel whose oldest row has shown no room for three cycles holds
  // no second row.
  function automatic bit promote_wanted(int pc);
    for (int h = 0; h < 2; h++) begin
      tb_burst b;
      if (!u_dut.head_read[h] || u_dut.head_row[h] || (exp_rd[h].size() == 0)) continue;
      b = exp_rd[h][0].burst;
      foreach (r_by_id[b.id][k]) begin
        tb_burst older;
        older = r_by_id[b.id][k];
        if (older == b) break;
        if (expect_row(older) && !older.row_started) begin
          if ((older.granted > 0) && (older.pc == pc)) return 1;
          break;
        end
      end
    end
    return 0;
  endfunction

  function automatic void check_rows(int pc);
    bit due;
    due = promote_wanted(pc) && !(rd_start_valid[pc] && (rd_start_port[pc] == port_t'(PORT)));

    // Head waiting for an older read of its ID on the other pseudo-channel
    if (u_dut.head_read[pc] && (exp_rd[pc].size() > 0)) begin
      foreach (r_by_id[exp_rd[pc][0].burst.id][k]) begin
        tb_burst older;
        older = r_by_id[exp_rd[pc][0].burst.id][k];
        if (older == exp_rd[pc][0].burst) break;
        if (!older.all_granted() && (older.pc != pc)) begin
          id_wait_cycles++;
          break;
        end
      end
    end

    if (promote[pc] != promote_due[pc]) begin
      fail($sformatf("promote %0d on pc %0d, expected %0d", promote[pc], pc, promote_due[pc]));
    end
    if (promote[pc]) promote_cycles++;
    promote_due[pc] = due;

    // A port becomes parked only by admitting a row, and only while fewer
    // than two other ports are parked
    if (parked[pc] && !parked_prev[pc]) begin
      if (!row_grant_prev[pc]) fail($sformatf("parked on pc %0d without a row admission", pc));
      if (park_full_prev[pc]) begin
        fail($sformatf("row parked on pc %0d while two other ports were parked", pc));
      end
    end
    if (parked[pc] && (rows_waiting[pc].size() == 0)) begin
      fail($sformatf("parked on pc %0d with no row waiting", pc));
    end
    if (req_grant[pc] && req[pc].row && !req[pc].write && park_full_prev[pc]) park_full_rows++;
    parked_prev[pc] = parked[pc];
    park_full_prev[pc] = ($countones(parked_others[pc]) >= 2);
    row_grant_prev[pc] = req_grant[pc] && req[pc].row && !req[pc].write;

    rsv_low_run[pc] = rsv_ok[pc] ? 0 : rsv_low_run[pc] + 1;
    if ((rsv_low_run[pc] >= 3) && (rows_waiting[pc].size() > 0)) parked_cycles++;
    if ((rsv_low_run[pc] >= 3) && (rows_waiting[pc].size() > 1)) begin
      fail($sformatf("%0d RD_rows waiting on pc %0d that cannot start", rows_waiting[pc].size(),
                     pc));
    end
  endfunction

  function automatic void on_r();
    tb_burst         b;
    tb_piece         p;
    bit      [511:0] exp_data;
    bit      [  1:0] exp_resp;
    longint          lat;
    if (r_open == null) begin
      if (r_by_id[rid].size() == 0) begin
        fail($sformatf("R beat for ID %0d with nothing outstanding", rid));
        return;
      end
      r_open = r_by_id[rid][0];
      r_beat = 0;
      if (!r_open.all_granted()) begin
        fail($sformatf("R burst uid %0d started with %0d of %0d pieces admitted", r_open.uid,
                       r_open.granted, r_open.pieces.size()));
      end
      lat = cycle - r_open.accept_cycle;
      if (lat > 65535) lat = 65535;
      if (lat > lat_max) lat_max = lat;
      if (!stat_rd_first || (longint'(stat_rd_lat) != lat)) begin
        fail($sformatf("latency report %0d/%0d, expected %0d", stat_rd_first, stat_rd_lat, lat));
      end
    end else begin
      if (int'(rid) != r_open.id)
        fail($sformatf("R interleaved: ID %0d inside ID %0d", rid, r_open.id));
      if (stat_rd_first) fail("latency report on a later beat");
    end
    b = r_open;
    if (r_stream && !b.error && (r_beat > 0)) begin
      longint back;
      longint piece_back;
      back       = b.all_back();
      piece_back = b.pieces[b.beat_piece[r_beat]].back_cycle;

      // Burst whose data is all back
      if ((back >= 0) && (back <= r_prev_cycle - RB_SETTLE)) begin
        stream_pairs++;
        stream_cycles += cycle - r_prev_cycle;
      end

      // Any beat whose own data is back
      if ((piece_back >= 0) && (piece_back <= r_prev_cycle - RB_SETTLE)) begin
        ready_pairs++;
        if (cycle != r_prev_cycle + 1) begin
          stream_gaps++;
          fail($sformatf(
               "uid %0d beat %0d sent %0d cycles after the previous one, its data back at %0d, all data back at %0d",
               b.uid,
               r_beat,
               cycle - r_prev_cycle,
               piece_back,
               back
               ));
        end
      end
    end
    r_prev_cycle = cycle;
    if (b.error) begin
      exp_data = '0;
      exp_resp = RESP_SLVERR;
    end else begin
      p = b.pieces[b.beat_piece[r_beat]];
      if (!p.returned) fail($sformatf("R beat of uid %0d before its data returned", b.uid));
      exp_data = p.rdata;
      exp_resp = p.rerr ? RESP_SLVERR : RESP_OKAY;
    end
    if (rdata != exp_data) fail($sformatf("RDATA of uid %0d beat %0d", b.uid, r_beat));
    if (rresp != exp_resp) fail($sformatf("RRESP %0d of uid %0d beat %0d", rresp, b.uid, r_beat));
    if (rlast != (r_beat == b.len)) fail($sformatf("RLAST of uid %0d beat %0d", b.uid, r_beat));
    r_beat++;
    if (rlast) begin
      void'(r_by_id[b.id].pop_front());
      r_open = null;
      rd_done++;
    end
  endfunction

  function automatic void on_bvalid(bit taken);
    tb_burst b;
    if (b_by_id[bid].size() == 0) begin
      fail($sformatf("B for ID %0d with nothing outstanding", bid));
      return;
    end
    b = b_by_id[bid][0];
    if (!b.wlast_done) fail($sformatf("B of uid %0d before WLAST", b.uid));
    if (b.granted != b.pieces.size()) begin
      fail($sformatf(
           "B of uid %0d with %0d of %0d pieces admitted", b.uid, b.granted, b.pieces.size()));
    end
    if (bresp != (b.error ? RESP_SLVERR : RESP_OKAY)) fail($sformatf("BRESP of uid %0d", b.uid));
    if (taken) begin
      void'(b_by_id[bid].pop_front());
      wr_done++;
    end
  endfunction

  // ===========================================================================
  // Cycle process: monitors first, then the next cycle's drive
  // ===========================================================================
  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: %0d cycles", WATCHDOG);

    if (!rst_n) begin
      if (awready || wready || arready || bvalid || rvalid) fail("port active in reset");
    end else if (rst_req == 0) begin
      // Handshakes of the cycle that just ended
      if (arvalid && arready) on_ar(cur_ar);
      if (u_dut.aw_take) on_aw_alloc();
      if (awvalid && awready) on_aw(cur_aw);
      if (wvalid && wready) on_w(cur_w, cur_w_beat);
      for (int pc = 0; pc < 2; pc++) begin
        if (wb_valid[pc] && wb_ready[pc]) on_wb(pc);
      end
      for (int pc = 0; pc < 2; pc++) check_rows(pc);
      for (int pc = 0; pc < 2; pc++) begin
        if (rd_start_valid[pc] && (rd_start_port[pc] == port_t'(PORT))) on_row_start(pc);
        if (req_grant[pc]) on_grant(pc);
        if (rb_valid[pc] && (rb_sent[pc] == null)) begin
          fail($sformatf("return on pc %0d without a piece", pc));
        end else if (rb_valid[pc]) begin
          rb_sent[pc].back_cycle = cycle;
        end
      end
      if (rvalid && rready) begin
        on_r();
        if (r_first_cycle < 0) r_first_cycle = cycle;
        r_last_cycle = cycle;
        r_beats_seen++;
      end else if (stat_rd_first) begin
        fail("latency report without an R beat");
      end
      if (bvalid) on_bvalid(bready);
    end

    if (rst_req > 0) begin
      if (!in_reset) flush();
      in_reset = 1;
      rst_req--;
      rst_n <= 1'b0;
      arvalid <= 1'b0;
      awvalid <= 1'b0;
      wvalid <= 1'b0;
      rready <= 1'b0;
      bready <= 1'b0;
      grant_en <= '0;
      wb_ready <= '0;
      rb_valid <= '0;
      wb_free_valid <= '0;
      start_cand <= '0;
      start_go <= '0;
      start_other <= '0;
      parked_others <= '0;
    end else begin
      rst_n <= 1'b1;
      force_first = in_reset;
      in_reset = 0;
      drive();
    end
  end

  task automatic drive();
    bit ar_taken;
    bit aw_taken;
    bit w_taken;
    ar_taken = arvalid && arready && rst_n;
    aw_taken = awvalid && awready && rst_n;
    w_taken  = wvalid && wready && rst_n;

    // AR
    if (ar_taken || force_first) arvalid <= 1'b0;
    if ((!arvalid || ar_taken || force_first) && ar_q.size() > 0 && (force_first || chance(
            p_arv
        ))) begin
      cur_ar = ar_q.pop_front();
      arvalid <= 1'b1;
      arid <= axi_id_t'(cur_ar.id);
      araddr <= cur_ar.addr;
      arlen <= 8'(cur_ar.len);
      arsize <= 3'(cur_ar.size);
      arburst <= 2'(cur_ar.kind);
      aruser <= cur_ar.user;
    end

    // AW, with its W beats queued behind
    if (aw_taken || force_first) awvalid <= 1'b0;
    if ((!awvalid || aw_taken || force_first) && aw_q.size() > 0 && (force_first || chance(
            p_awv
        ))) begin
      cur_aw = aw_q.pop_front();
      awvalid <= 1'b1;
      awid <= axi_id_t'(cur_aw.id);
      awaddr <= cur_aw.addr;
      awlen <= 8'(cur_aw.len);
      awsize <= 3'(cur_aw.size);
      awburst <= 2'(cur_aw.kind);
      awuser <= cur_aw.user;
      for (int i = 0; i <= cur_aw.len; i++) begin
        w_q_burst.push_back(cur_aw);
        w_q_beat.push_back(i);
      end
    end

    // W
    if (w_taken || force_first) wvalid <= 1'b0;
    if ((!wvalid || w_taken || force_first) && w_q_burst.size() > 0 && chance(p_wv)) begin
      cur_w = w_q_burst.pop_front();
      cur_w_beat = w_q_beat.pop_front();
      wvalid <= 1'b1;
      wdata  <= cur_w.wdata[cur_w_beat];
      wstrb  <= cur_w.wstrb[cur_w_beat];
      wlast  <= (cur_w_beat == cur_w.len);
    end

    // R and B acceptance
    rready <= !hold_r && (cycle > hold_r_cycles) && 1'(chance(p_rready));
    bready <= 1'(chance(p_bready));

    // Back end
    for (int pc = 0; pc < 2; pc++) begin
      grant_en[pc] <= 1'(chance(p_grant));
      start_go[pc] <= start_cand[pc] && rsv_ok[pc];
      start_go_burst[pc] <= start_cand_burst[pc];
      start_cand[pc] <= 1'b0;
      start_other[pc] <= 1'b0;
      if (chance(p_opark)) begin
        for (int q = 0; q < NUM_PORTS; q++) parked_others[pc][q] <= (q != PORT) && chance(50);
      end
      if ((rows_waiting[pc].size() > 0) && chance(p_start)) begin
        start_cand[pc] <= 1'b1;
        start_cand_burst[pc] <= burst_t'(rows_waiting[pc][0].dut_burst);
      end else if (!(start_cand[pc] && rsv_ok[pc]) && chance(p_other)) begin
        start_other[pc] <= 1'b1;
        start_other_burst[pc] <= burst_t'($urandom);
      end
      wb_ready[pc] <= 1'(chance(p_wbr));

      rb_valid[pc] <= 1'b0;
      if (pending_rb[pc].size() > 0 && cycle > hold_ret && chance(p_ret)) begin
        int      k;
        tb_piece p;
        k = $urandom % pending_rb[pc].size();
        p = pending_rb[pc][k];
        pending_rb[pc].delete(k);
        p.rdata = rand_data();
        p.rerr = 1'(chance(p_rerr));
        p.returned = 1;
        rb_sent[pc] = p;
        rb_valid[pc] <= 1'b1;
        rb_slot[pc]  <= rb_slot_t'(p.slot);
        rb_data[pc]  <= p.rdata;
        rb_err[pc]   <= p.rerr;
      end

      wb_free_valid[pc] <= 1'b0;
      if (pending_free[pc].size() > 0 && chance(p_free)) begin
        int k;
        int slot;
        k = $urandom % pending_free[pc].size();
        slot = pending_free[pc][k];
        pending_free[pc].delete(k);
        wb_busy[pc][slot%WB_PORT_SLOTS] = 0;
        wb_free_valid[pc] <= 1'b1;
        wb_free_slot[pc]  <= wb_slot_t'(slot);
      end
    end
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================
  function automatic void gen_phase();
    for (int i = 0; i < n_rd; i++) next_ar_q.push_back(gen_burst(1'b0));
    for (int i = 0; i < n_wr; i++) next_aw_q.push_back(gen_burst(1'b1));
  endfunction

  function automatic bit idle_model();
    bit idle;
    idle = (rd_done == total_rd) && (wr_done == total_wr);
    for (int pc = 0; pc < 2; pc++) begin
      idle = idle && (exp_rd[pc].size() == 0) && (exp_wr[pc].size() == 0)
          && (exp_wb[pc].size() == 0) && (pending_rb[pc].size() == 0)
          && (rows_waiting[pc].size() == 0);
    end
    return idle;
  endfunction

  // Knobs come from the test list as plusargs
  function automatic void configure();
    int value;
    if ($value$plusargs("N_RD=%d", value)) n_rd = value;
    if ($value$plusargs("N_WR=%d", value)) n_wr = value;
    if ($value$plusargs("W_INCR=%d", value)) w_incr = value;
    if ($value$plusargs("W_WRAP=%d", value)) w_wrap = value;
    if ($value$plusargs("W_FIXED=%d", value)) w_fixed = value;
    if ($value$plusargs("P_ROW=%d", value)) p_row = value;
    if ($value$plusargs("P_HINT=%d", value)) p_hint = value;
    if ($value$plusargs("P_NARROW=%d", value)) p_narrow = value;
    if ($value$plusargs("P_LONG=%d", value)) p_long = value;
    if ($value$plusargs("BEAT_CAP=%d", value)) beat_cap = value;
    if ($value$plusargs("P_PARTIAL=%d", value)) p_partial = value;
    if ($value$plusargs("P_SPECIAL=%d", value)) p_special = value;
    if ($value$plusargs("P_MAINT=%d", value)) p_maint = value;
    if ($value$plusargs("ID_MAX=%d", value)) id_max = value;
    if ($value$plusargs("P_ARV=%d", value)) p_arv = value;
    if ($value$plusargs("P_AWV=%d", value)) p_awv = value;
    if ($value$plusargs("P_WV=%d", value)) p_wv = value;
    if ($value$plusargs("P_RREADY=%d", value)) p_rready = value;
    if ($value$plusargs("P_BREADY=%d", value)) p_bready = value;
    if ($value$plusargs("P_GRANT=%d", value)) p_grant = value;
    if ($value$plusargs("P_RET=%d", value)) p_ret = value;
    if ($value$plusargs("P_FREE=%d", value)) p_free = value;
    if ($value$plusargs("P_WBR=%d", value)) p_wbr = value;
    if ($value$plusargs("P_RERR=%d", value)) p_rerr = value;
    if ($value$plusargs("RESETS=%d", value)) n_resets = value;
    if ($value$plusargs("MIN_ROW_REQS=%d", value)) min_row_requests = value;
    if ($value$plusargs("MIN_ROW_DEMOTED=%d", value)) min_row_demoted = value;
    if ($value$plusargs("HOLD_RET=%d", value)) hold_ret = value;
    if ($value$plusargs("PARTITION=%h", value)) part_reg = 16'(value);
    if ($value$plusargs("P_PAGE=%d", value)) p_page = value;
    if ($value$plusargs("P_START=%d", value)) p_start = value;
    if ($value$plusargs("P_OTHER=%d", value)) p_other = value;
    if ($value$plusargs("HOLD_R=%d", value)) hold_r_cycles = value;
    if ($value$plusargs("MIN_BYPASS=%d", value)) min_bypass = value;
    if ($value$plusargs("MIN_PROMOTE=%d", value)) min_promote = value;
    if ($value$plusargs("MIN_PARKED=%d", value)) min_parked = value;
    if ($value$plusargs("MIN_ID_WAIT=%d", value)) min_id_wait = value;
    if ($value$plusargs("MIN_EARLY=%d", value)) min_early = value;
    if ($value$plusargs("P_OPARK=%d", value)) p_opark = value;
    if ($value$plusargs("MIN_PARK_FULL=%d", value)) min_park_full = value;
    full_rate = $test$plusargs("FULL_RATE");
    r_stream = $test$plusargs("R_STREAM");
    debug = $test$plusargs("DEBUG");
  endfunction

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    configure();
    partition.pc_mask = part_reg[1:0];
    partition.bank_lo = part_reg[11:8];
    partition.bank_hi = part_reg[15:12];
    rst_n = 1'b0;
    arvalid = 1'b0;
    awvalid = 1'b0;
    wvalid = 1'b0;
    rready = 1'b0;
    bready = 1'b0;
    grant_en = '0;
    wb_ready = '0;
    rb_valid = '0;
    wb_free_valid = '0;

    hold_r = full_rate;
    gen_phase();
    rst_req = 4;
    @(posedge clk);
    while (rst_req > 0 || in_reset) @(posedge clk);

    // Resets in mid-traffic, each followed by a new phase that starts with an
    // access in the first cycle after reset
    for (int phase = 0; phase < n_resets; phase++) begin
      repeat (300 + ($urandom % 1500)) @(posedge clk);
      gen_phase();
      rst_req = 1 + int'($urandom % 5);
      @(posedge clk);
      while (rst_req > 0 || in_reset) @(posedge clk);
    end

    if (full_rate) begin
      while (!(ar_q.size() == 0 && !arvalid && exp_rd[0].size() == 0 && exp_rd[1].size() == 0
               && pending_rb[0].size() == 0 && pending_rb[1].size() == 0))
      @(posedge clk);
      repeat (20) @(posedge clk);
      p_rready = 100;
      hold_r   = 0;
    end

    while (!idle_model()) @(posedge clk);
    repeat (50) @(posedge clk);

    // Nothing left over
    if (req_valid != '0 || wb_valid != '0 || rvalid || bvalid) fail("port not idle at the end");
    for (int pc = 0; pc < 2; pc++) begin
      if (exp_wr[pc].size() != 0 || exp_rd[pc].size() != 0) fail("pieces never requested");
    end

    if (full_rate && (r_last_cycle - r_first_cycle + 1 != r_beats_seen)) begin
      fail($sformatf(
           "R beats not back to back: %0d beats over %0d cycles",
           r_beats_seen,
           r_last_cycle - r_first_cycle + 1
           ));
    end

    if (r_stream) begin
      $display("R beats %0d over %0d cycles from first to last: %0.3f beats per cycle",
               r_beats_seen, r_last_cycle - r_first_cycle + 1,
               real'(r_beats_seen) / real'(r_last_cycle - r_first_cycle + 1));
      $display("beats of bursts with all data back: %0d over %0d cycles, %0.3f beats per cycle",
               stream_pairs, stream_cycles,
               (stream_cycles == 0) ? 0.0 : real'(stream_pairs) / real'(stream_cycles));
      $display("beats checked with their own data back: %0d, late %0d", ready_pairs, stream_gaps);
      if (stream_pairs < 1000) fail("too few beats followed a burst whose data was all back");
    end

    // Row request forms seen
    $display("row requests %0d (at least %0d expected), row writes demoted %0d (at least %0d)",
             row_requests, min_row_requests, row_demoted, min_row_demoted);
    if (row_requests < min_row_requests) fail("too few row requests");
    $display("rows started %0d, column reads past a waiting row %0d (at least %0d), promote cycles %0d (at least %0d), cycles with a row that cannot start %0d (at least %0d)",
             rows_started, bypasses, min_bypass, promote_cycles, min_promote, parked_cycles,
             min_parked);
    if (bypasses < min_bypass) fail("too few column reads past a waiting row");
    if (promote_cycles < min_promote) fail("too few promote cycles");
    if (parked_cycles < min_parked) fail("too few cycles with a row that cannot start");
    $display("head cycles waiting for an older read of the ID on the other pseudo-channel %0d (at least %0d)",
             id_wait_cycles, min_id_wait);
    if (id_wait_cycles < min_id_wait) fail("too few waits for the other pseudo-channel");
    $display("column bursts whose first data was back before their last piece was admitted %0d (at least %0d)",
             early_data, min_early);
    if (early_data < min_early) fail("too few bursts with data back before the last admission");
    $display("RD_rows admitted while two other ports were parked %0d (at least %0d)",
             park_full_rows, min_park_full);
    if (park_full_rows < min_park_full) fail("too few rows admitted beside two parked ports");
    if (row_demoted < min_row_demoted) fail("too few demoted row writes");

    $display(
        "%s: reads %0d (%0d errors), writes %0d (%0d errors), row-classified %0d, row requests %0d, cycles %0d, max latency %0d",
        test_name, total_rd, stat_rd_err, total_wr, stat_wr_err, stat_rows, row_requests, cycle,
        lat_max);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
