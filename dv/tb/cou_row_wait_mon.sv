// =============================================================================
// cou_row_wait_mon.sv : where one port's reads wait, per pseudo-channel
// =============================================================================

// Passive. With +ROW_WAIT_MON=<cycle> every cycle from that one on is put in
// exactly one class per pseudo-channel, the first that applies in the order
// of the table. The table is printed after +ROW_WAIT_SPAN cycles (200,000
// unless given) and at the end of a simulation that ends before then, since
// a failing test stops without running final blocks. The
// classes follow the watched port's reads backwards from the data bus: its
// own data, its sequence started, its entry in the row queue, its head at
// the arbiter, and its return space.

module cou_row_wait_mon
  import cou_pkg::*;
#(
    parameter int PORT = 0
) (
    input logic i_clk,
    input logic i_rst_n
);

  localparam int NUM_ENTRIES = 2 * ROW_ENTRIES;

  typedef enum int {
    W_DATA,
    W_STARTED,
    W_Q_FRESH,
    W_Q_BEHIND_OTHER,
    W_Q_BEHIND_OWN,
    W_Q_VBA_BUSY,
    W_Q_GEN_BUSY,
    W_Q_BEATEN,
    W_A_GRANT,
    W_A_STOPPED,
    W_A_OWNED,
    W_A_BLOCK,
    W_A_TOKEN,
    W_A_REFRESH,
    W_A_QUEUE_FULL,
    W_A_NOT_COVERED,
    W_A_COL_SPACE,
    W_A_OTHER_PICK,
    W_RS_FULL,
    W_AR_WAIT,
    W_NONE,
    W_COUNT
  } wait_e;

  string names[W_COUNT] = '{
      "data of the port on the bus",
      "own sequence chosen, no data yet",
      "row entry admitted last cycle",
      "row entry behind another port's row of its block",
      "row entry behind its own older row of its block",
      "row entry free to go, VBA not ready or column work on it",
      "row entry a candidate, no choice this cycle",
      "row entry a candidate, another port's row chosen",
      "head granted",
      "head stopped (admission off)",
      "column head, row path owns its VBA",
      "column head, block order",
      "column head, aged-row token on its VBA",
      "head on a VBA closed by refresh",
      "head, queue full",
      "head not covered by its deficit",
      "column head eligible, another port picked",
      "head eligible, another port picked",
      "no head, return space cannot take a 4 KB read",
      "no head, AR waiting at the port",
      "no head, nothing for this pseudo-channel"
  };

  longint start;
  longint span;
  longint cycle;
  bit     enabled;
  bit     printed;
  longint count [NUM_PC][W_COUNT];

  initial begin
    enabled = $value$plusargs("ROW_WAIT_MON=%d", start);
    if (!$value$plusargs("ROW_WAIT_SPAN=%d", span)) span = 200000;
    cycle   = 0;
    printed = 1'b0;
    foreach (count[pc, w]) count[pc][w] = 0;
  end

  // Classification per pseudo-channel
  function automatic wait_e classify(int pc);
    logic     [NUM_ENTRIES-1:0] mine;
    logic     [NUM_ENTRIES-1:0] valid;
    logic     [NUM_ENTRIES-1:0] chosen;
    logic     [NUM_ENTRIES-1:0] fresh;
    logic     [NUM_ENTRIES-1:0] block_wait;
    logic     [NUM_ENTRIES-1:0][NUM_ENTRIES-1:0] bound;
    logic     [NUM_ENTRIES-1:0] cand;
    logic     [NUM_ENTRIES-1:0] pick;
    logic     [NUM_ENTRIES-1:0][NUM_ENTRIES-1:0] older;
    vba_t     [NUM_ENTRIES-1:0] vba;
    req_id_t  [NUM_ENTRIES-1:0] src;
    logic     [NUM_VBAS-1:0]    vba_ready;
    logic                       choose;
    logic                       rb_valid;
    logic                       behind_other;
    int                         used;
    wait_e                      cls;

    if (pc == 0) begin
      valid     = tb_top.dut.g_pc[0].u_pc.u_row_gen.u_queue.valid_r;
      chosen    = tb_top.dut.g_pc[0].u_pc.u_row_gen.u_queue.chosen_r;
      fresh     = tb_top.dut.g_pc[0].u_pc.u_row_gen.u_queue.fresh_r;
      block_wait = tb_top.dut.g_pc[0].u_pc.u_row_gen.u_queue.block_wait;
      bound     = tb_top.dut.g_pc[0].u_pc.u_row_gen.u_queue.bound;
      cand      = tb_top.dut.g_pc[0].u_pc.u_row_gen.u_queue.cand;
      pick      = tb_top.dut.g_pc[0].u_pc.u_row_gen.u_queue.o_pick;
      older     = tb_top.dut.g_pc[0].u_pc.u_row_gen.u_queue.older_r;
      vba       = tb_top.dut.g_pc[0].u_pc.u_row_gen.u_queue.vba_r;
      src       = tb_top.dut.g_pc[0].u_pc.u_row_gen.u_queue.src_r;
      vba_ready = tb_top.dut.g_pc[0].u_pc.u_row_gen.u_queue.i_vba_ready;
      choose    = tb_top.dut.g_pc[0].u_pc.u_row_gen.u_queue.i_choose;
    end else begin
      valid     = tb_top.dut.g_pc[1].u_pc.u_row_gen.u_queue.valid_r;
      chosen    = tb_top.dut.g_pc[1].u_pc.u_row_gen.u_queue.chosen_r;
      fresh     = tb_top.dut.g_pc[1].u_pc.u_row_gen.u_queue.fresh_r;
      block_wait = tb_top.dut.g_pc[1].u_pc.u_row_gen.u_queue.block_wait;
      bound     = tb_top.dut.g_pc[1].u_pc.u_row_gen.u_queue.bound;
      cand      = tb_top.dut.g_pc[1].u_pc.u_row_gen.u_queue.cand;
      pick      = tb_top.dut.g_pc[1].u_pc.u_row_gen.u_queue.o_pick;
      older     = tb_top.dut.g_pc[1].u_pc.u_row_gen.u_queue.older_r;
      vba       = tb_top.dut.g_pc[1].u_pc.u_row_gen.u_queue.vba_r;
      src       = tb_top.dut.g_pc[1].u_pc.u_row_gen.u_queue.src_r;
      vba_ready = tb_top.dut.g_pc[1].u_pc.u_row_gen.u_queue.i_vba_ready;
      choose    = tb_top.dut.g_pc[1].u_pc.u_row_gen.u_queue.i_choose;
    end
    rb_valid = tb_top.dut.g_port[PORT].u_axi_port.u_rd.i_rb_valid[pc];
    if (pc == 0) begin
      used = int'(tb_top.dut.g_port[PORT].u_axi_port.u_rd.g_slot[0].u_rsv.adm_pos_r
                  - tb_top.dut.g_port[PORT].u_axi_port.u_rd.g_slot[0].u_rsv.free_r);
    end else begin
      used = int'(tb_top.dut.g_port[PORT].u_axi_port.u_rd.g_slot[1].u_rsv.adm_pos_r
                  - tb_top.dut.g_port[PORT].u_axi_port.u_rd.g_slot[1].u_rsv.free_r);
    end

    for (int e = 0; e < NUM_ENTRIES; e++) begin
      mine[e] = valid[e] && (int'(src[e]) == PORT) && (e < ROW_ENTRIES);
    end

    // Data and sequences
    if (rb_valid) return W_DATA;
    if (|(mine & chosen)) return W_STARTED;

    // Row queue
    if (|mine) begin
      cls = W_COUNT;
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        if (mine[e] && (cls == W_COUNT)) begin
          behind_other = 1'b0;
          for (int j = 0; j < NUM_ENTRIES; j++) begin
            if (valid[j] && older[e][j] && (vba[j] == vba[e]) && (int'(src[j]) != PORT)
                && bound[e][j]) begin
              behind_other = 1'b1;
            end
          end
          if (fresh[e]) cls = W_Q_FRESH;
          else if (block_wait[e]) cls = behind_other ? W_Q_BEHIND_OTHER : W_Q_BEHIND_OWN;
          else if (!vba_ready[vba[e]]) cls = W_Q_VBA_BUSY;
          else if (cand[e] && !choose) cls = W_Q_GEN_BUSY;
          else if (cand[e] && !pick[e]) cls = W_Q_BEATEN;
          else if (pick[e]) cls = W_STARTED;
        end
      end
      if (cls != W_COUNT) return cls;
    end

    // Arbiter head
    if (arb_valid(pc)) return arb_class(pc);

    // Return space and the AR channel
    if (used > RB_SLOTS - ROW_BEATS) return W_RS_FULL;
    if (tb_top.dut.g_port[PORT].u_axi_port.u_rd.i_arvalid
        && (tb_top.dut.g_port[PORT].u_axi_port.u_rd.i_ar_pc == 1'(pc))) begin
      return W_AR_WAIT;
    end
    return W_NONE;
  endfunction

  function automatic logic arb_valid(int pc);
    if (pc == 0) return tb_top.dut.u_qos.g_arb[0].u_arb.i_req_valid[PORT];
    return tb_top.dut.u_qos.g_arb[1].u_arb.i_req_valid[PORT];
  endfunction

  function automatic wait_e arb_class(int pc);
    logic        grant, covered, row;
    head_class_e cls;
    if (pc == 0) begin
      grant   = tb_top.dut.u_qos.g_arb[0].u_arb.grant[PORT];
      cls     = tb_top.dut.u_qos.g_arb[0].u_arb.head_class[PORT];
      covered = tb_top.dut.u_qos.g_arb[0].u_arb.covered[PORT];
      row     = tb_top.dut.u_qos.g_arb[0].u_arb.head_row[PORT];
    end else begin
      grant   = tb_top.dut.u_qos.g_arb[1].u_arb.grant[PORT];
      cls     = tb_top.dut.u_qos.g_arb[1].u_arb.head_class[PORT];
      covered = tb_top.dut.u_qos.g_arb[1].u_arb.covered[PORT];
      row     = tb_top.dut.u_qos.g_arb[1].u_arb.head_row[PORT];
    end
    if (grant) return W_A_GRANT;
    case (cls)
      HEAD_STOPPED: return W_A_STOPPED;
      HEAD_REFRESH: return W_A_REFRESH;
      HEAD_OWNED:   return W_A_OWNED;
      HEAD_BLOCK:   return W_A_BLOCK;
      HEAD_TOKEN:   return W_A_TOKEN;
      HEAD_SPACE:   return W_A_QUEUE_FULL;
      default:      ;
    endcase
    if (!covered) return W_A_NOT_COVERED;
    return row ? W_A_OTHER_PICK : W_A_COL_SPACE;
  endfunction

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      cycle <= cycle + 1;
      if (enabled && (cycle >= start) && (cycle < start + span)) begin
        for (int pc = 0; pc < NUM_PC; pc++) begin
          count[pc][classify(pc)]++;
        end
      end
      if (enabled && !printed && (cycle == start + span)) begin
        print_table();
        printed = 1'b1;
      end
    end
  end

  final begin
    if (!printed) print_table();
  end

  function automatic void print_table();
    longint total;
    if (enabled) begin
      total = 0;
      for (int w = 0; w < W_COUNT; w++) total += count[0][w];
      $display("ROW_WAIT_MON port %0d, %0d cycles from cycle %0d", PORT, total, start);
      $display("ROW_WAIT_MON %-52s %10s %7s %10s %7s", "class", "PC0", "%", "PC1", "%");
      for (int w = 0; w < W_COUNT; w++) begin
        $display("ROW_WAIT_MON %-52s %10d %6.2f%% %10d %6.2f%%", names[w], count[0][w],
                 100.0 * real'(count[0][w]) / real'(total > 0 ? total : 1), count[1][w],
                 100.0 * real'(count[1][w]) / real'(total > 0 ? total : 1));
      end
    end
  endfunction

endmodule
