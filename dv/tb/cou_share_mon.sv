// =============================================================================
// cou_share_mon.sv : read service of every port seen at the AXI ports
// =============================================================================

// Passive, on the AR and R channels only. With +SHARE_MON=<cycle> it follows
// every read burst from its AR handshake to RLAST and prints per port, for
// the +SHARE_SPAN cycles (100,000 unless given) that start at that cycle,
// the R beats, the cycles with AR refused, the reads outstanding, the idle R
// cycles and the waits of the bursts. Cycles are numbered as the
// testbench's env.cycle, so the start can be taken from a share window of a
// test. A burst is a row burst when it qualifies as RD_row by its AR fields,
// and a beat belongs to the pseudo-channel of its own address.

module cou_share_mon
  import cou_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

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
    input logic      [NUM_PORTS-1:0]                 i_rlast
);

  localparam int NUM_KINDS = 2;
  localparam int K_COL = 0;
  localparam int K_ROW = 1;

  typedef struct {
    int     id;
    int     kind;
    longint addr;
    int     len;
    int     size;
    int     burst;
    int     beat;
    int     first_pc;
    longint accept;
  } burst_t;

  // ===========================================================================
  // State and figures
  // ===========================================================================
  longint start;
  longint span;
  longint cycle;
  bit     enabled;
  bit     printed;
  burst_t reads         [NUM_PORTS][$];
  longint ar_present    [NUM_PORTS];
  int     ar_pc         [NUM_PORTS];
  int     ar_kind       [NUM_PORTS];

  longint beats         [NUM_PORTS][NUM_KINDS][NUM_PC];
  longint ar_stall      [NUM_PORTS][NUM_KINDS][NUM_PC];
  longint outstanding   [NUM_PORTS][NUM_KINDS][NUM_PC];
  longint r_idle        [NUM_PORTS];
  longint accepted      [NUM_PORTS][NUM_KINDS];
  longint ar_wait       [NUM_PORTS][NUM_KINDS];
  longint first_beats   [NUM_PORTS][NUM_KINDS][NUM_PC];
  longint first_wait    [NUM_PORTS][NUM_KINDS][NUM_PC];
  longint last_beats    [NUM_PORTS][NUM_KINDS];
  longint last_wait     [NUM_PORTS][NUM_KINDS];

  initial begin
    enabled = $value$plusargs("SHARE_MON=%d", start);
    if (!$value$plusargs("SHARE_SPAN=%d", span)) span = 100000;
    cycle   = 0;
    printed = 1'b0;
    foreach (ar_present[p]) ar_present[p] = -1;
    foreach (beats[p, k, pc]) begin
      beats[p][k][pc]       = 0;
      ar_stall[p][k][pc]    = 0;
      outstanding[p][k][pc] = 0;
      first_beats[p][k][pc] = 0;
      first_wait[p][k][pc]  = 0;
    end
    foreach (accepted[p, k]) begin
      accepted[p][k]   = 0;
      ar_wait[p][k]    = 0;
      last_beats[p][k] = 0;
      last_wait[p][k]  = 0;
    end
    foreach (r_idle[p]) r_idle[p] = 0;
  end

  // ===========================================================================
  // Burst geometry
  // ===========================================================================
  function automatic int row_kind(logic [29:0] addr, logic [7:0] len, logic [2:0] size,
                                  logic [1:0] burst, logic user);
    return (user && (addr[11:0] == 12'h000) && (len == 8'd63) && (size == 3'd6)
            && (burst == 2'b01)) ? K_ROW : K_COL;
  endfunction

  // Address of beat n of a burst (AXI4 FIXED, INCR and WRAP)
  function automatic longint beat_addr(burst_t b, int n);
    longint bytes   = longint'(1) << b.size;
    longint aligned = b.addr & ~(bytes - 1);
    longint total;
    longint low;
    if (b.burst == 0) return b.addr;
    if (b.burst == 1) return (n == 0) ? b.addr : aligned + longint'(n) * bytes;
    total = (longint'(b.len) + 1) * bytes;
    low   = b.addr - (b.addr % total);
    return low + ((b.addr - low + longint'(n) * bytes) % total);
  endfunction

  function automatic int beat_pc(burst_t b, int n);
    longint a = beat_addr(b, n);
    return int'(a[12]);
  endfunction

  // ===========================================================================
  // Per-cycle observation
  // ===========================================================================
  function automatic bit in_span();
    return enabled && (cycle >= start) && (cycle < start + span);
  endfunction

  function automatic void observe(int p);
    bit count = in_span();

    // Bursts in flight at the start of the cycle
    if (count) begin
      foreach (reads[p][k]) outstanding[p][reads[p][k].kind][beat_pc(reads[p][k], reads[p][k].beat)]++;
      if (reads[p].size() != 0 && i_rvalid[p] !== 1'b1) r_idle[p]++;
    end

    // R beat, taken for the oldest burst of its ID. The waits are counted
    // for bursts whose first or last beat falls in the span.
    if (i_rvalid[p] === 1'b1 && i_rready[p] === 1'b1) begin
      for (int k = 0; k < reads[p].size(); k++) begin
        int kind;
        if (reads[p][k].id != int'(i_rid[p])) continue;
        kind = reads[p][k].kind;
        if (count) begin
          beats[p][kind][beat_pc(reads[p][k], reads[p][k].beat)]++;
          if (reads[p][k].beat == 0) begin
            first_beats[p][kind][reads[p][k].first_pc]++;
            first_wait[p][kind][reads[p][k].first_pc] += cycle - reads[p][k].accept;
          end
        end
        reads[p][k].beat++;
        if (i_rlast[p] === 1'b1 || reads[p][k].beat > reads[p][k].len) begin
          if (count) begin
            last_beats[p][kind]++;
            last_wait[p][kind] += cycle - reads[p][k].accept;
          end
          reads[p].delete(k);
        end
        break;
      end
    end

    // AR: the wait from ARVALID and the handshake
    if (i_arvalid[p] !== 1'b1) begin
      ar_present[p] = -1;
      return;
    end
    if (ar_present[p] < 0) begin
      ar_present[p] = cycle;
      ar_pc[p]      = int'(i_araddr[p][12]);
      ar_kind[p]    = row_kind(i_araddr[p], i_arlen[p], i_arsize[p], i_arburst[p], i_aruser[p][0]);
    end
    if (i_arready[p] !== 1'b1) begin
      if (count) ar_stall[p][ar_kind[p]][ar_pc[p]]++;
      return;
    end
    begin
      burst_t b;
      b.id     = int'(i_arid[p]);
      b.kind   = ar_kind[p];
      b.addr   = longint'(i_araddr[p]);
      b.len    = int'(i_arlen[p]);
      b.size   = int'(i_arsize[p]);
      b.burst  = int'(i_arburst[p]);
      b.beat     = 0;
      b.first_pc = beat_pc(b, 0);
      b.accept   = cycle;
      reads[p].push_back(b);
      if (count) begin
        accepted[p][b.kind]++;
        ar_wait[p][b.kind] += cycle - ar_present[p];
      end
    end
    ar_present[p] = -1;
  endfunction

  always @(posedge i_clk) begin
    if (enabled) begin
      if (i_rst_n !== 1'b1) begin
        foreach (reads[p]) reads[p].delete();
        foreach (ar_present[p]) ar_present[p] = -1;
      end else begin
        for (int p = 0; p < NUM_PORTS; p++) observe(p);
      end
      if (!printed && cycle == start + span) begin
        print_table();
        printed = 1'b1;
      end
    end
    cycle <= cycle + 1;
  end

  // A failing test stops without running final blocks, so the table is
  // printed at the end of the span as well
  final begin
    if (enabled && !printed) print_table();
  end

  // ===========================================================================
  // Report
  // ===========================================================================
  function automatic real ratio(longint num, longint den);
    return (den == 0) ? 0.0 : real'(num) / real'(den);
  endfunction

  function automatic void print_row(string name, real value[NUM_PORTS], bit whole);
    string line = $sformatf("SHARE_MON %-44s", name);
    for (int p = 0; p < NUM_PORTS; p++) begin
      line = {line, whole ? $sformatf(" %10d", longint'(value[p])) : $sformatf(" %10.3f", value[p])};
    end
    $display("%s", line);
  endfunction

  function automatic void print_table();
    longint measured = (cycle < start + span) ? cycle - start : span;
    longint all_beats = 0;
    longint port_beats[NUM_PORTS];
    real    v[NUM_PORTS];
    if (measured <= 0) begin
      $display("SHARE_MON no cycle measured: start %0d, end of simulation at cycle %0d", start, cycle);
      return;
    end
    foreach (port_beats[p]) begin
      port_beats[p] = 0;
      for (int k = 0; k < NUM_KINDS; k++) begin
        for (int pc = 0; pc < NUM_PC; pc++) port_beats[p] += beats[p][k][pc];
      end
      all_beats += port_beats[p];
    end
    $display("SHARE_MON %0d cycles from cycle %0d, %0d R beats, %.3f beats per cycle", measured, start,
             all_beats, ratio(all_beats, measured));
    $display("SHARE_MON %-44s %10s %10s %10s %10s", "figure", "port 0", "port 1", "port 2", "port 3");
    foreach (v[p]) v[p] = ratio(port_beats[p], all_beats);
    print_row("share of R beats", v, 0);
    foreach (v[p]) v[p] = real'(port_beats[p]);
    print_row("R beats", v, 1);
    for (int pc = 0; pc < NUM_PC; pc++) begin
      foreach (v[p]) v[p] = real'(beats[p][K_ROW][pc]);
      print_row($sformatf("R beats of row bursts, PC%0d", pc), v, 1);
      foreach (v[p]) v[p] = real'(beats[p][K_COL][pc]);
      print_row($sformatf("R beats of column bursts, PC%0d", pc), v, 1);
    end
    for (int pc = 0; pc < NUM_PC; pc++) begin
      foreach (v[p]) v[p] = real'(ar_stall[p][K_ROW][pc]);
      print_row($sformatf("ARVALID, no ARREADY, row burst to PC%0d", pc), v, 1);
      foreach (v[p]) v[p] = real'(ar_stall[p][K_COL][pc]);
      print_row($sformatf("ARVALID, no ARREADY, column burst to PC%0d", pc), v, 1);
    end
    for (int pc = 0; pc < NUM_PC; pc++) begin
      foreach (v[p]) v[p] = ratio(outstanding[p][K_ROW][pc], measured);
      print_row($sformatf("mean row bursts outstanding, PC%0d", pc), v, 0);
      foreach (v[p]) v[p] = ratio(outstanding[p][K_COL][pc], measured);
      print_row($sformatf("mean column bursts outstanding, PC%0d", pc), v, 0);
    end
    foreach (v[p]) v[p] = real'(r_idle[p]);
    print_row("RVALID low with reads outstanding", v, 1);
    foreach (v[p]) v[p] = real'(accepted[p][K_ROW]);
    print_row("row bursts accepted", v, 1);
    foreach (v[p]) v[p] = real'(accepted[p][K_COL]);
    print_row("column bursts accepted", v, 1);
    foreach (v[p]) v[p] = ratio(ar_wait[p][K_ROW], accepted[p][K_ROW]);
    print_row("mean ARVALID to handshake, row bursts", v, 0);
    foreach (v[p]) v[p] = ratio(ar_wait[p][K_COL], accepted[p][K_COL]);
    print_row("mean ARVALID to handshake, column bursts", v, 0);
    for (int pc = 0; pc < NUM_PC; pc++) begin
      foreach (v[p]) v[p] = ratio(first_wait[p][K_ROW][pc], first_beats[p][K_ROW][pc]);
      print_row($sformatf("mean handshake to first beat, row, PC%0d", pc), v, 0);
      foreach (v[p]) v[p] = ratio(first_wait[p][K_COL][pc], first_beats[p][K_COL][pc]);
      print_row($sformatf("mean handshake to first beat, column, PC%0d", pc), v, 0);
    end
    foreach (v[p]) v[p] = ratio(last_wait[p][K_ROW], last_beats[p][K_ROW]);
    print_row("mean handshake to RLAST, row bursts", v, 0);
    foreach (v[p]) v[p] = ratio(last_wait[p][K_COL], last_beats[p][K_COL]);
    print_row("mean handshake to RLAST, column bursts", v, 0);
  endfunction

endmodule
