// =============================================================================
// cou_qos_credit.sv : entry credits of one column queue with reservations
// =============================================================================

module cou_qos_credit
  import cou_pkg::*;
#(
    parameter int ENTRIES = RD_ENTRIES,
    parameter int RESV_W  = RESV_RD_W
) (
    input logic                            i_clk,
    input logic                            i_rst_n,
    input logic [NUM_REQS-1:0][RESV_W-1:0] i_resv,

    // Admission into this queue, one-hot or zero
    input logic [NUM_REQS-1:0] i_adm,

    // Entry released by the back end
    input logic    i_retire_valid,
    input req_id_t i_retire_src,

    // Space for the next cycle
    output logic [NUM_REQS-1:0] o_ok,
    output logic [NUM_REQS-1:0] o_resv,
    output logic                o_in_use
);

  // The flags of the next cycle are prepared from the current counts and
  // retires for every admission outcome, and the grant only selects among
  // them, so the reservation sums stay off the admission path.

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int CNT_W = $clog2(ENTRIES + 1);
  localparam int SUM_W = CNT_W + 3;

  // ===========================================================================
  // Signals
  // ===========================================================================
  logic [NUM_REQS-1:0][CNT_W-1:0] used_r;
  logic [NUM_REQS-1:0][CNT_W-1:0] used_nxt;
  logic [   CNT_W-1:0]            total_r;
  logic [   CNT_W-1:0]            total_nxt;
  logic [NUM_REQS-1:0][CNT_W-1:0] used_base;
  logic [   CNT_W-1:0]            total_base;
  logic [   CNT_W-1:0]            free_base;
  logic [NUM_REQS-1:0][CNT_W-1:0] unused;
  logic [   SUM_W-1:0]            unused_sum;
  logic [NUM_REQS-1:0][SUM_W-1:0] others;
  logic [NUM_REQS-1:0]            under;
  logic [NUM_REQS-1:0]            under_next;
  logic [NUM_REQS-1:0]            cover_same;
  logic [NUM_REQS-1:0]            cover_less;
  logic                           free_one;
  logic                           free_two;
  logic                           adm_any;
  logic                           adm_under;
  logic [NUM_REQS-1:0]            ok_r;
  logic [NUM_REQS-1:0]            ok_nxt;
  logic [NUM_REQS-1:0]            resv_r;
  logic [NUM_REQS-1:0]            resv_nxt;

  // ===========================================================================
  // Counts after this cycle's retire
  // ===========================================================================
  always_comb begin
    for (int r = 0; r < NUM_REQS; r++) begin
      used_base[r] = used_r[r];
      if (i_retire_valid && (i_retire_src == req_id_t'(r))) begin
        used_base[r] = used_r[r] - 1'b1;
      end
    end
    total_base = i_retire_valid ? total_r - 1'b1 : total_r;
    free_base  = CNT_W'(ENTRIES) - total_base;
  end

  // ===========================================================================
  // Reservation terms, before the grant is known
  // ===========================================================================
  // A requester may take a free entry while it is under its reservation, or
  // while the free entries exceed the unused reservations of all others.
  always_comb begin
    unused_sum = '0;
    for (int r = 0; r < NUM_REQS; r++) begin
      under[r]      = (used_base[r] < CNT_W'(i_resv[r]));
      under_next[r] = ({1'b0, used_base[r]} + 1'b1 < (CNT_W + 1)'(i_resv[r]));
      unused[r]     = under[r] ? CNT_W'(i_resv[r]) - used_base[r] : '0;
      unused_sum    = unused_sum + SUM_W'(unused[r]);
    end
    for (int r = 0; r < NUM_REQS; r++) begin
      others[r]     = unused_sum - SUM_W'(unused[r]);
      cover_same[r] = (SUM_W'(free_base) > others[r]);
      cover_less[r] = (SUM_W'(free_base) > others[r] + 1'b1);
    end
    free_one = (free_base != '0);
    free_two = (free_base > CNT_W'(1));
  end

  // ===========================================================================
  // Selection by the admission
  // ===========================================================================
  assign adm_any   = |i_adm;
  assign adm_under = |(i_adm & under);

  always_comb begin
    for (int r = 0; r < NUM_REQS; r++) begin
      if (!adm_any) begin
        ok_nxt[r]   = free_one && (under[r] || cover_same[r]);
        resv_nxt[r] = free_one && under[r];
      end else if (i_adm[r]) begin
        ok_nxt[r]   = free_two && (under_next[r] || cover_less[r]);
        resv_nxt[r] = free_two && under_next[r];
      end else begin
        ok_nxt[r]   = free_two && (under[r] || (adm_under ? cover_same[r] : cover_less[r]));
        resv_nxt[r] = free_two && under[r];
      end
      used_nxt[r] = used_base[r] + CNT_W'(i_adm[r]);
    end
    total_nxt = total_base + CNT_W'(adm_any);
  end

  // ===========================================================================
  // Registers
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_r  <= '0;
      total_r <= '0;
      ok_r    <= '0;
      resv_r  <= '0;
    end else begin
      used_r  <= used_nxt;
      total_r <= total_nxt;
      ok_r    <= ok_nxt;
      resv_r  <= resv_nxt;
    end
  end

  assign o_ok     = ok_r;
  assign o_resv   = resv_r;
  assign o_in_use = (total_r != '0);

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // Total never exceeds the queue and matches the per-requester counts
  a_total_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) total_r <= CNT_W'(ENTRIES));

  a_total_sum :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    total_r == used_r[0] + used_r[1] + used_r[2] + used_r[3] + used_r[4]);

  // Retires only for entries in use
  a_retire_held :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    i_retire_valid |-> (int'(i_retire_src) < NUM_REQS) && (used_r[i_retire_src] != '0));

  // Admission only with a credit, one requester at a time
  a_adm_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_adm));

  a_adm_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_adm & ~ok_r) == '0);
`endif

endmodule
