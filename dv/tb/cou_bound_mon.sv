// =============================================================================
// cou_bound_mon.sv : row start and 64-byte read latency bound checks
// =============================================================================

// Passive. It sees the AXI ports, the PHY command stream and APB only, never
// a net inside the design, and reports through tb_error.

module cou_bound_mon
  import cou_pkg::*;
  import cou_tb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_pclk,

    // AXI ports
    input logic      [NUM_PORTS-1:0]                 i_arvalid,
    input logic      [NUM_PORTS-1:0]                 i_arready,
    input axi_id_t   [NUM_PORTS-1:0]                 i_arid,
    input axi_addr_t [NUM_PORTS-1:0]                 i_araddr,
    input logic      [NUM_PORTS-1:0][           7:0] i_arlen,
    input logic      [NUM_PORTS-1:0][           2:0] i_arsize,
    input logic      [NUM_PORTS-1:0][           1:0] i_arburst,
    input logic      [NUM_PORTS-1:0][AXI_USER_W-1:0] i_aruser,
    input logic      [NUM_PORTS-1:0]                 i_rvalid,
    input logic      [NUM_PORTS-1:0]                 i_rready,
    input axi_id_t   [NUM_PORTS-1:0]                 i_rid,
    input logic      [NUM_PORTS-1:0][           1:0] i_rresp,
    input logic      [NUM_PORTS-1:0]                 i_rlast,
    input logic      [NUM_PORTS-1:0]                 i_awvalid,
    input logic      [NUM_PORTS-1:0]                 i_awready,
    input axi_id_t   [NUM_PORTS-1:0]                 i_awid,
    input axi_addr_t [NUM_PORTS-1:0]                 i_awaddr,
    input logic      [NUM_PORTS-1:0][           7:0] i_awlen,
    input logic      [NUM_PORTS-1:0][           2:0] i_awsize,
    input logic      [NUM_PORTS-1:0][           1:0] i_awburst,
    input logic      [NUM_PORTS-1:0][AXI_USER_W-1:0] i_awuser,
    input logic      [NUM_PORTS-1:0]                 i_wvalid,
    input logic      [NUM_PORTS-1:0]                 i_wready,
    input axi_strb_t [NUM_PORTS-1:0]                 i_wstrb,
    input logic      [NUM_PORTS-1:0]                 i_wlast,
    input logic      [NUM_PORTS-1:0]                 i_bvalid,
    input logic      [NUM_PORTS-1:0]                 i_bready,
    input axi_id_t   [NUM_PORTS-1:0]                 i_bid,
    input logic      [NUM_PORTS-1:0][           1:0] i_bresp,

    // PHY command stream
    input logic  [NUM_PC-1:0][NUM_PHASES-1:0] i_cmd_valid,
    input cmd_e  [NUM_PC-1:0][NUM_PHASES-1:0] i_cmd_kind,
    input bank_t [NUM_PC-1:0][NUM_PHASES-1:0] i_cmd_bank,
    input row_t  [NUM_PC-1:0][NUM_PHASES-1:0] i_cmd_row,
    input col_t  [NUM_PC-1:0][NUM_PHASES-1:0] i_cmd_col,
    input logic  [NUM_PC-1:0][NUM_PHASES-1:0] i_cmd_probe,

    // APB
    input logic        i_psel,
    input logic        i_penable,
    input logic        i_pwrite,
    input logic [11:0] i_paddr,
    input logic [31:0] i_pwdata,
    input logic [31:0] i_prdata,
    input logic        i_pready,
    input logic        i_pslverr
);

  // ===========================================================================
  // Bounds
  // ===========================================================================
  localparam longint R_SPEC        = 507;
  localparam longint TOKEN_PERIOD  = 2577;
  localparam longint ROW_AGE_RESET = 512;
  localparam longint SEQ_MARGIN    = 1000;
  localparam int     MAINT_ROW     = 16383;
  localparam int     NUM_REGS      = 1024;

  // Rules that take a 64-byte read out of the bound's case, first match
  // counted. Row requests are taken out by the recovery, training and
  // register rules only. The recovery after a core reset runs from the
  // reset to the last of the 16 REFPB of the sweep on the pseudo-channel.
  // Training runs from a CTRL.train_start write to the first later STATUS
  // read with train_busy clear and init_done or train_error set.
  typedef enum int {
    SK_NONE,
    SK_RECOVERY,
    SK_RREADY,
    SK_OLDER_ROW,
    SK_OTHER_COL,
    SK_MAINT,
    SK_TRAINING,
    SK_REFRESH,
    SK_WEIGHT,
    SK_CONFIG,
    SK_COUNT
  } skip_e;

  string skip_names[SK_COUNT] = '{
      "in the case",
      "recovery after a core reset",
      "RREADY low during the wait",
      "older row read of its port outstanding",
      "64-byte traffic of another port",
      "maintenance column traffic",
      "training or MRS during the wait",
      "two refresh batches of its VBA",
      "port of weight 0",
      "register off its reset value"
  };

  // ===========================================================================
  // Request records
  // ===========================================================================
  typedef struct {
    longint serial;
    int     id;
    bit     is_row;
    bit     single;
    int     pc;
    int     vba;
    int     row;
    longint present;
    longint accept;
    longint first_beat;
    int     beats_left;
    bit     in_burst;
    bit     all_slverr;
    skip_e  skip;
    int     refs;
    bit     fired;
  } rd_item_t;

  typedef struct {
    longint serial;
    int     id;
    bit     is_row;
    bit     demoted;
    bit     wlast;
    bit     b_done;
    int     pc;
  } wr_item_t;

  typedef struct {
    longint serial;
    int     port;
    bit     write;
    int     pc;
    int     vba;
    int     row;
    longint accept;
    longint owed_ok;
    longint older_act;
    bit     skipped;
    bit     fired;
  } row_item_t;

  longint    cycle;
  longint    serial;
  rd_item_t  reads[NUM_PORTS][$];
  wr_item_t  writes[NUM_PORTS][$];
  row_item_t rows[$];
  longint    ar_present[NUM_PORTS];

  // Configuration seen on APB
  int        weight[NUM_PORTS];
  longint    row_age;
  bit        off_reset[NUM_REGS];
  int        off_count;
  bit        training;
  longint    training_since;
  bit        recovering[NUM_PC];
  int        sweep_left[NUM_PC];

  // Figures
  longint    r_bound;
  longint    reads_checked;
  longint    reads_over_spec;
  longint    read_worst;
  longint    read_worst_serial;
  longint    skips[SK_COUNT];
  longint    not_single;
  longint    rows_checked;
  longint    rows_skipped;
  longint    rows_dropped;
  longint    rows_unmatched;
  longint    row_worst;
  longint    seqs_unmatched;
  longint    errors;

  cou_cmd_monitor mon[NUM_PC];
  longint         seqs_seen[NUM_PC];

  initial begin
    if (!$value$plusargs("BOUND_MON_R=%d", r_bound)) r_bound = 600;
    cycle  = 0;
    serial = 0;
    for (int pc = 0; pc < NUM_PC; pc++) begin
      mon[pc] = new(pc, $sformatf("bound_mon_pc%0d", pc));
      mon[pc].ref_order_check = 0;
      seqs_seen[pc] = 0;
    end
    config_reset();
    training = 0;
    foreach (skips[k]) skips[k] = 0;
    reads_checked = 0;
    reads_over_spec = 0;
    read_worst = 0;
    read_worst_serial = -1;
    not_single = 0;
    rows_checked = 0;
    rows_skipped = 0;
    rows_dropped = 0;
    rows_unmatched = 0;
    row_worst = 0;
    seqs_unmatched = 0;
    errors = 0;
  end

  function automatic void config_reset();
    foreach (weight[p]) weight[p] = 1;
    row_age = ROW_AGE_RESET;
    foreach (off_reset[a]) off_reset[a] = 0;
    off_count = 0;
  endfunction

  function automatic longint s_bound();
    return row_age + 8 * TOKEN_PERIOD;
  endfunction

  function automatic void fail(string msg);
    errors++;
    tb_error("bound_mon", msg);
  endfunction

  // ===========================================================================
  // Classification
  // ===========================================================================
  function automatic bit qualifies_row(logic [29:0] addr, logic [7:0] len, logic [2:0] size,
                                       logic [1:0] burst, logic user);
    return user && (addr[11:0] == 12'h000) && (len == 8'd63) && (size == 3'd6) && (burst == 2'b01);
  endfunction

  // One 64-byte piece: FIXED, an INCR burst inside one block, or a WRAP
  // burst of at most 64 bytes
  function automatic bit one_piece(logic [29:0] addr, logic [7:0] len, logic [2:0] size,
                                   logic [1:0] burst);
    longint bytes = (longint'(len) + 1) << size;
    longint first = longint'(addr) & ~((longint'(1) << size) - 1);
    if (burst == 2'b00) return 1;
    if (burst == 2'b10) return bytes <= 64;
    return (first >> 6) == ((first + bytes - 1) >> 6);
  endfunction

  function automatic bit maint_col(int pc, cmd_e kind, int bank, bit probe);
    if (!(kind inside {CMD_RD, CMD_RDA, CMD_WR, CMD_WRA})) return 0;
    if (probe) return 1;
    return (bank == 11 || bank == 15) && (int'(mon[pc].act_row[bank]) == MAINT_ROW);
  endfunction

  // Registers whose reset value the bounds assume
  function automatic bit config_reg(int addr, output bit [31:0] reset, output bit [31:0] mask);
    if (addr >= 'h040 && addr < 'h040 + 4 * NUM_TIMING && addr % 4 == 0) begin
      reset = timing_default((addr - 'h040) / 4);
      mask  = timing_mask((addr - 'h040) / 4);
      return 1;
    end
    mask = 32'hFFFF_FFFF;
    case (addr)
      'h114: begin reset = 64;   mask = 32'hFF;   end
      'h118: begin reset = 1024; mask = 32'hFFFF; end
      'h11C: begin reset = 1024; mask = 32'hFFF;  end
      'h120, 'h124, 'h128, 'h12C: begin reset = 32'h0408; mask = 32'h1F3F; end
      'h130: begin reset = 32'h0404; mask = 32'h1F3F; end
      'h160: begin reset = 32'h0818; mask = 32'h3F3F; end
      'h164: begin reset = 256;  mask = 32'hFFF;  end
      'h168: begin reset = 16;   mask = 32'h3F;   end
      default: return 0;
    endcase
    return 1;
  endfunction

  // ===========================================================================
  // APB
  // ===========================================================================
  always @(posedge i_pclk) begin
    if (i_psel && i_penable && i_pready && !i_pslverr) begin
      if (i_pwrite) begin
        bit [31:0] reset;
        bit [31:0] mask;
        bit        off;
        int        a;
        a = int'(i_paddr);
        if (a >= 'h100 && a < 'h100 + 4 * NUM_PORTS && a % 4 == 0) weight[(a - 'h100) / 4] = int'(i_pwdata[7:0]);
        if (a == 'h16C) row_age = longint'(i_pwdata[11:0]);
        if (a == 'h004 && i_pwdata[8]) begin
          training       = 1;
          training_since = cycle;
        end
        if (config_reg(a, reset, mask)) begin
          off = ((i_pwdata & mask) != (reset & mask));
          if (off && !off_reset[a]) off_count++;
          if (!off && off_reset[a]) off_count--;
          off_reset[a] = off;
        end
      end else if (i_paddr == 12'h008 && training && cycle > training_since + 100
                   && !i_prdata[2] && (i_prdata[0] || i_prdata[3])) begin
        training = 0;
      end
    end
  end

  // ===========================================================================
  // Row sequences against row requests
  // ===========================================================================
  function automatic void match_seq(int pc, cou_row_seq s);
    longint act = s.act_a / 2;
    for (int i = 0; i < rows.size(); i++) begin
      if (rows[i].pc != pc || rows[i].write != s.write || rows[i].vba != s.vba
          || rows[i].row != s.row || rows[i].accept > act) begin
        continue;
      end
      finish_row(rows[i], act);
      rows.delete(i);
      return;
    end
    seqs_unmatched++;
  endfunction

  // A row's clock starts at its AR handshake, or the WLAST of a row write,
  // and for a row read no earlier than the drain of its port's older reads
  // on its pseudo-channel to RB_SLOTS - 64 owed beats and the ACT A of each
  // older row read there. Its start is the ACT A of its sequence. ACT A of
  // an older row comes a few cycles after that row's choice, so the clock
  // can start that much late.
  function automatic longint row_clock(row_item_t r);
    longint from = r.accept;
    if (r.write) return from;
    if (r.owed_ok < 0) return -1;
    for (int j = 0; j < rows.size(); j++) begin
      if (rows[j].serial < r.serial && !rows[j].write && rows[j].port == r.port && rows[j].pc == r.pc) return -1;
    end
    if (r.owed_ok > from) from = r.owed_ok;
    if (r.older_act > from) from = r.older_act;
    return from;
  endfunction

  function automatic void finish_row(row_item_t r, longint act);
    longint from = row_clock(r);
    longint wait_cycles;
    for (int j = 0; j < rows.size(); j++) begin
      if (!r.write && !rows[j].write && rows[j].port == r.port && rows[j].pc == r.pc
          && rows[j].serial > r.serial && rows[j].older_act < act) begin
        rows[j].older_act = act;
      end
    end
    if (r.skipped) begin
      rows_skipped++;
      return;
    end
    // A row read that starts before its older reads drain is within its bound
    if (from < 0) from = act;
    wait_cycles = act - from;
    if (wait_cycles < 0) wait_cycles = 0;
    rows_checked++;
    if (wait_cycles > row_worst) row_worst = wait_cycles;
    if (wait_cycles > s_bound()) begin
      fail($sformatf("%s_row port %0d pc %0d VBA %0d row %0d: ACT A at cycle %0d, %0d cycles after its clock started at %0d, row start bound %0d",
                     r.write ? "WR" : "RD", r.port, r.pc, r.vba, r.row, act, wait_cycles, from,
                     s_bound()));
    end
  endfunction

  // First cycle in which the beats owed by a row read's older reads on its
  // pseudo-channel leave room for its 64
  function automatic void row_space();
    for (int i = 0; i < rows.size(); i++) begin
      longint owed = 0;
      int     p    = rows[i].port;
      if (rows[i].write || rows[i].owed_ok >= 0) continue;
      for (int k = 0; k < reads[p].size(); k++) begin
        if (reads[p][k].serial < rows[i].serial && reads[p][k].pc == rows[i].pc) owed += reads[p][k].beats_left;
      end
      if (owed <= RB_SLOTS - ROW_BEATS) rows[i].owed_ok = cycle;
    end
  endfunction

  function automatic void row_watch();
    for (int i = 0; i < rows.size(); i++) begin
      longint from;
      if (training || off_count > 0 || recovering[rows[i].pc]) rows[i].skipped = 1;
      if (rows[i].skipped || rows[i].fired || rows[i].accept < 0) continue;
      from = row_clock(rows[i]);
      if (from < 0) continue;
      if (cycle - from > s_bound() + SEQ_MARGIN) begin
        rows[i].fired = 1;
        fail($sformatf("%s_row port %0d pc %0d VBA %0d row %0d: no row sequence %0d cycles after its clock started at cycle %0d, row start bound %0d",
                       rows[i].write ? "WR" : "RD", rows[i].port, rows[i].pc, rows[i].vba,
                       rows[i].row, cycle - from, from, s_bound()));
      end
    end
  endfunction

  function automatic void drop_row(longint serial_of);
    for (int i = 0; i < rows.size(); i++) begin
      if (rows[i].serial == serial_of) begin
        rows_dropped++;
        rows.delete(i);
        return;
      end
    end
  endfunction

  // ===========================================================================
  // 64-byte reads
  // ===========================================================================
  function automatic void read_marks(bit other_col[NUM_PORTS][NUM_PC], bit maint[NUM_PC],
                                     bit mrs[NUM_PC]);
    for (int p = 0; p < NUM_PORTS; p++) begin
      foreach (reads[p][k]) begin
        if (!reads[p][k].single || reads[p][k].first_beat >= 0) continue;
        if (reads[p][k].skip != SK_NONE) continue;
        if (recovering[reads[p][k].pc]) reads[p][k].skip = SK_RECOVERY;
        else if (!i_rready[p]) reads[p][k].skip = SK_RREADY;
        else if (other_col[p][reads[p][k].pc]) reads[p][k].skip = SK_OTHER_COL;
        else if (maint[reads[p][k].pc]) reads[p][k].skip = SK_MAINT;
        else if (training || mrs[reads[p][k].pc]) reads[p][k].skip = SK_TRAINING;
        else if (reads[p][k].refs >= 2) reads[p][k].skip = SK_REFRESH;
        else if (weight[p] == 0) reads[p][k].skip = SK_WEIGHT;
        else if (off_count > 0) reads[p][k].skip = SK_CONFIG;
        if (reads[p][k].skip == SK_NONE && !reads[p][k].fired
            && cycle - reads[p][k].present > r_bound) begin
          reads[p][k].fired = 1;
          fail($sformatf("64-byte read port %0d id %0d pc %0d VBA %0d row %0d: no R beat %0d cycles after ARVALID at cycle %0d, bound %0d",
                         p, reads[p][k].id, reads[p][k].pc, reads[p][k].vba, reads[p][k].row,
                         cycle - reads[p][k].present, reads[p][k].present, r_bound));
        end
      end
    end
  endfunction

  function automatic void first_beat(int p, int k);
    longint wait_cycles = cycle - reads[p][k].present;
    reads[p][k].first_beat = cycle;
    if (!reads[p][k].single) return;
    skips[reads[p][k].skip]++;
    if (reads[p][k].skip != SK_NONE) begin
      if (skips[reads[p][k].skip] <= 3) begin
        $display("[%0t] bound_mon: 64-byte read port %0d id %0d pc %0d VBA %0d left out of the bound (%s), %0d cycles from ARVALID",
                 $time, p, reads[p][k].id, reads[p][k].pc, reads[p][k].vba,
                 skip_names[reads[p][k].skip], wait_cycles);
      end
      return;
    end
    reads_checked++;
    if (wait_cycles > R_SPEC) reads_over_spec++;
    if (wait_cycles > read_worst) begin
      read_worst        = wait_cycles;
      read_worst_serial = reads[p][k].serial;
    end
    if (wait_cycles > r_bound && !reads[p][k].fired) begin
      fail($sformatf("64-byte read port %0d id %0d pc %0d VBA %0d row %0d: first R beat %0d cycles after ARVALID at cycle %0d, bound %0d",
                     p, reads[p][k].id, reads[p][k].pc, reads[p][k].vba, reads[p][k].row,
                     wait_cycles, reads[p][k].present, r_bound));
    end
  endfunction

  // ===========================================================================
  // Per cycle
  // ===========================================================================
  function automatic void drop_all();
    for (int p = 0; p < NUM_PORTS; p++) begin
      reads[p].delete();
      writes[p].delete();
      ar_present[p] = -1;
    end
    rows_dropped += rows.size();
    rows.delete();
    for (int pc = 0; pc < NUM_PC; pc++) begin
      mon[pc].drop_run();
      recovering[pc] = 1;
      sweep_left[pc] = 2 * NUM_VBAS;
    end
    config_reset();
    training = 0;
  endfunction

  function automatic void observe_phy(output bit maint[NUM_PC], output bit mrs[NUM_PC]);
    for (int pc = 0; pc < NUM_PC; pc++) begin
      maint[pc] = 0;
      mrs[pc]   = 0;
      for (int ph = 0; ph < NUM_PHASES; ph++) begin
        cmd_e kind = i_cmd_kind[pc][ph];
        int   bank = int'(i_cmd_bank[pc][ph]);
        if (i_cmd_valid[pc][ph] !== 1'b1) continue;
        if (maint_col(pc, kind, bank, i_cmd_probe[pc][ph])) maint[pc] = 1;
        if (kind == CMD_MRS) mrs[pc] = 1;
        if (kind == CMD_REFPB && recovering[pc]) begin
          sweep_left[pc]--;
          if (sweep_left[pc] == 0) recovering[pc] = 0;
        end
        if (kind == CMD_REFPB && !bank[2]) begin
          for (int p = 0; p < NUM_PORTS; p++) begin
            foreach (reads[p][k]) begin
              if (reads[p][k].pc == pc && reads[p][k].first_beat < 0
                  && reads[p][k].vba == {bank[3], bank[1:0]}) begin
                reads[p][k].refs++;
              end
            end
          end
        end
        mon[pc].observe(2 * cycle + ph, kind, i_cmd_bank[pc][ph], i_cmd_row[pc][ph],
                        i_cmd_col[pc][ph]);
        if (mon[pc].seqs_total() != seqs_seen[pc]) begin
          seqs_seen[pc] = mon[pc].seqs_total();
          match_seq(pc, mon[pc].seqs[$]);
        end
      end
    end
  endfunction

  function automatic void observe_ar(int p);
    rd_item_t r;
    if (i_arvalid[p] !== 1'b1) begin
      ar_present[p] = -1;
      return;
    end
    if (ar_present[p] < 0) ar_present[p] = cycle;
    if (i_arready[p] !== 1'b1) return;
    r.serial     = serial++;
    r.id         = int'(i_arid[p]);
    r.is_row     = qualifies_row(i_araddr[p], i_arlen[p], i_arsize[p], i_arburst[p], i_aruser[p][0]);
    r.single     = !r.is_row && one_piece(i_araddr[p], i_arlen[p], i_arsize[p], i_arburst[p]);
    r.pc         = int'(i_araddr[p][12]);
    r.vba        = int'(i_araddr[p][15:13]);
    r.row        = int'(i_araddr[p][29:16]);
    r.present    = ar_present[p];
    r.accept     = cycle;
    r.first_beat = -1;
    r.beats_left = int'(i_arlen[p]) + 1;
    r.in_burst   = 0;
    r.all_slverr = 1;
    r.skip       = SK_NONE;
    r.refs       = 0;
    r.fired      = 0;
    if (!r.is_row && !r.single) not_single++;
    foreach (reads[p][k]) begin
      if (reads[p][k].is_row && reads[p][k].pc == r.pc) r.skip = SK_OLDER_ROW;
    end
    reads[p].push_back(r);
    if (r.is_row) begin
      row_item_t w;
      w.serial  = r.serial;
      w.port    = p;
      w.write   = 0;
      w.pc      = r.pc;
      w.vba     = r.vba;
      w.row     = r.row;
      w.accept    = cycle;
      w.owed_ok   = -1;
      w.older_act = -1;
      w.skipped = training || off_count > 0 || recovering[r.pc];
      w.fired   = 0;
      rows.push_back(w);
    end
    ar_present[p] = -1;
  endfunction

  function automatic void observe_r(int p);
    int k;
    if (!(i_rvalid[p] === 1'b1 && i_rready[p] === 1'b1)) return;
    k = -1;
    foreach (reads[p][j]) begin
      if (k < 0 && reads[p][j].id == int'(i_rid[p]) && reads[p][j].beats_left > 0) k = j;
    end
    if (k < 0) return;
    if (reads[p][k].first_beat < 0) first_beat(p, k);
    if (i_rresp[p] != 2'b10) reads[p][k].all_slverr = 0;
    reads[p][k].beats_left--;
    if (i_rlast[p] || reads[p][k].beats_left == 0) begin
      if (reads[p][k].is_row) begin
        for (int i = 0; i < rows.size(); i++) begin
          if (rows[i].serial == reads[p][k].serial) begin
            if (!reads[p][k].all_slverr) rows_unmatched++;
            rows_dropped++;
            rows.delete(i);
            break;
          end
        end
      end
      reads[p].delete(k);
    end
  endfunction

  function automatic void observe_w(int p);
    wr_item_t w;
    if (i_awvalid[p] === 1'b1 && i_awready[p] === 1'b1) begin
      w.serial  = serial++;
      w.id      = int'(i_awid[p]);
      w.is_row  = qualifies_row(i_awaddr[p], i_awlen[p], i_awsize[p], i_awburst[p], i_awuser[p][0]);
      w.demoted = 0;
      w.wlast   = 0;
      w.b_done  = 0;
      w.pc      = int'(i_awaddr[p][12]);
      writes[p].push_back(w);
      if (w.is_row) begin
        row_item_t r;
        r.serial  = w.serial;
        r.port    = p;
        r.write   = 1;
        r.pc      = w.pc;
        r.vba     = int'(i_awaddr[p][15:13]);
        r.row     = int'(i_awaddr[p][29:16]);
        r.accept    = -1;
        r.owed_ok   = -1;
        r.older_act = -1;
        r.skipped = training || off_count > 0 || recovering[r.pc];
        r.fired   = 0;
        rows.push_back(r);
      end
    end
    if (i_wvalid[p] === 1'b1 && i_wready[p] === 1'b1) begin
      for (int k = 0; k < writes[p].size(); k++) begin
        if (writes[p][k].wlast) continue;
        for (int b = 0; b < 8; b++) begin
          if (i_wstrb[p][8*b+:8] != 8'h00 && i_wstrb[p][8*b+:8] != 8'hFF) writes[p][k].demoted = 1;
        end
        if (i_wlast[p]) begin
          writes[p][k].wlast = 1;
          foreach (rows[i]) begin
            if (rows[i].serial == writes[p][k].serial) rows[i].accept = cycle;
          end
          if (writes[p][k].is_row && writes[p][k].demoted) drop_row(writes[p][k].serial);
        end
        break;
      end
    end
    if (i_bvalid[p] === 1'b1 && i_bready[p] === 1'b1) begin
      for (int k = 0; k < writes[p].size(); k++) begin
        if (writes[p][k].id != int'(i_bid[p]) || !writes[p][k].wlast) continue;
        if (i_bresp[p] == 2'b10 && writes[p][k].is_row) drop_row(writes[p][k].serial);
        writes[p].delete(k);
        break;
      end
    end
  endfunction

  always @(posedge i_clk) begin
    bit maint[NUM_PC];
    bit mrs[NUM_PC];
    bit other_col[NUM_PORTS][NUM_PC];
    bit col_out[NUM_PORTS][NUM_PC];
    if (i_rst_n !== 1'b1) begin
      drop_all();
    end else begin
      observe_phy(maint, mrs);
      for (int p = 0; p < NUM_PORTS; p++) begin
        observe_r(p);
        observe_ar(p);
        observe_w(p);
      end

      // Column bursts of each port per pseudo-channel
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int pc = 0; pc < NUM_PC; pc++) col_out[p][pc] = 0;
        foreach (reads[p][k]) if (!reads[p][k].is_row) col_out[p][reads[p][k].pc] = 1;
        foreach (writes[p][k]) if (!writes[p][k].is_row || writes[p][k].demoted) col_out[p][writes[p][k].pc] = 1;
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int pc = 0; pc < NUM_PC; pc++) begin
          other_col[p][pc] = 0;
          for (int q = 0; q < NUM_PORTS; q++) if (q != p && col_out[q][pc]) other_col[p][pc] = 1;
        end
      end
      read_marks(other_col, maint, mrs);
      row_space();
      row_watch();
    end
    cycle <= cycle + 1;
  end

  // ===========================================================================
  // Figures
  // ===========================================================================
  final begin
    string skipped;
    string sep;
    skipped = "";
    for (int k = 1; k < SK_COUNT; k++) begin
      sep     = (k == 1) ? "" : ", ";
      skipped = {skipped, sep, $sformatf("%s %0d", skip_names[k], skips[k])};
    end
    $display("BOUND_MON 64-byte reads: %0d checked against %0d cycles, worst %0d, %0d above the specification's %0d; left out: %s; %0d read bursts of more than one piece not timed",
             reads_checked, r_bound, read_worst, reads_over_spec, R_SPEC, skipped, not_single);
    $display("BOUND_MON row requests: %0d checked against the row start bound %0d, worst %0d; %0d left out (recovery, training or register off reset), %0d dropped (refused, demoted, reset or completed), %0d completed with no recognised sequence, %0d still pending; %0d row sequences with no port request (maintenance); %0d bound errors",
             rows_checked, s_bound(), row_worst, rows_skipped, rows_dropped, rows_unmatched,
             rows.size(), seqs_unmatched, errors);
  end

endmodule
