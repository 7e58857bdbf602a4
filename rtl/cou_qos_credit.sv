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

    // Grant of this cycle, one-hot or zero, and the requesters whose heads
    // go into this queue
    input logic [NUM_REQS-1:0] i_grant,
    input logic [NUM_REQS-1:0] i_head_in_queue,

    // Entry released by the back end
    input logic    i_retire_valid,
    input req_id_t i_retire_src,

    // Space for the next cycle, and space by the requester's own right
    output logic [NUM_REQS-1:0] o_ok,
    output logic [NUM_REQS-1:0] o_resv,
    output logic                o_in_use
);

  // The flags of the next cycle are prepared from the counts for every
  // admission outcome and registered, and the registered admission selects
  // them, so neither the reservation sums nor the flag select are on the
  // admission path. The admission and the retire are both registered before
  // they reach the counts. A late retire only delays its credit, and the
  // registered admission is added back wherever a count is read.

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int CNT_W = $clog2(ENTRIES + 1);
  localparam int SUM_W = CNT_W + 3;

  // ===========================================================================
  // Signals
  // ===========================================================================
  // Counts and their pending updates
  logic    [NUM_REQS-1:0][   CNT_W-1:0] used_r;
  logic    [NUM_REQS-1:0][   CNT_W-1:0] used_nxt;
  logic    [   CNT_W-1:0]               total_r;
  logic    [   CNT_W-1:0]               total_nxt;
  logic    [NUM_REQS-1:0]               adm_r;
  logic                                 retire_valid_r;
  req_id_t                              retire_src_r;
  logic    [NUM_REQS-1:0][   CNT_W-1:0] used_now;
  logic    [   CNT_W-1:0]               total_now;
  logic    [NUM_REQS-1:0][   CNT_W-1:0] used_base;
  logic    [   CNT_W-1:0]               total_base;
  logic    [   CNT_W-1:0]               free_base;

  // Reservation terms
  logic    [NUM_REQS-1:0][   CNT_W-1:0] unused;
  logic    [   SUM_W-1:0]               unused_sum;
  logic    [NUM_REQS-1:0][   SUM_W-1:0] others;
  logic    [NUM_REQS-1:0]               under;
  logic    [NUM_REQS-1:0][  RESV_W-1:0] own_limit;
  logic    [NUM_REQS-1:0]               own;
  logic    [NUM_REQS-1:0]               own_next;
  logic    [NUM_REQS-1:0]               cover_same;
  logic    [NUM_REQS-1:0]               cover_less;
  logic                                 free_one;
  logic                                 free_two;

  // Flags for each admission outcome
  logic    [NUM_REQS-1:0]               adm;
  logic    [NUM_REQS-1:0]               ok_idle;
  logic    [NUM_REQS-1:0]               resv_idle;
  logic    [NUM_REQS-1:0][NUM_REQS-1:0] ok_by;
  logic    [NUM_REQS-1:0][NUM_REQS-1:0] resv_by;
  logic    [NUM_REQS-1:0]               ok_idle_r;
  logic    [NUM_REQS-1:0]               resv_idle_r;
  logic    [NUM_REQS-1:0][NUM_REQS-1:0] ok_change;
  logic    [NUM_REQS-1:0][NUM_REQS-1:0] resv_change;
  logic    [NUM_REQS-1:0][NUM_REQS-1:0] ok_change_r;
  logic    [NUM_REQS-1:0][NUM_REQS-1:0] resv_change_r;
  logic                                 held_r;
  logic    [NUM_REQS-1:0]               ok;
  logic    [NUM_REQS-1:0]               resv;
  logic                                 in_use;

  // ===========================================================================
  // Counts with last cycle's admission and retire
  // ===========================================================================
  always_comb begin
    for (int r = 0; r < NUM_REQS; r++) begin
      used_now[r]  = used_r[r] + CNT_W'(adm_r[r]);
      used_base[r] = used_now[r];
      if (retire_valid_r && (retire_src_r == req_id_t'(r))) begin
        used_base[r] = used_now[r] - 1'b1;
      end
    end
    total_now  = total_r + CNT_W'(|adm_r);
    total_base = retire_valid_r ? total_now - 1'b1 : total_now;
    free_base  = CNT_W'(ENTRIES) - total_base;
  end

  assign used_nxt  = used_base;
  assign total_nxt = total_base;

  // ===========================================================================
  // Reservation terms, before the admission is known
  // ===========================================================================
  // A requester may take a free entry by its own right while it holds fewer
  // entries than its reservation, or than one where the reservation is 0,
  // and otherwise while the free entries exceed the unused reservations of
  // all others. The unused reservations leave the one entry out, so that no
  // reservation setting locks a requester out of the queue.
  always_comb begin
    unused_sum = '0;
    for (int r = 0; r < NUM_REQS; r++) begin
      own_limit[r] = (i_resv[r] != '0) ? i_resv[r] : RESV_W'(1);
      under[r]     = (used_base[r] < CNT_W'(i_resv[r]));
      own[r]       = (used_base[r] < CNT_W'(own_limit[r]));
      own_next[r]  = ({1'b0, used_base[r]} + 1'b1 < (CNT_W + 1)'(own_limit[r]));
      unused[r]    = under[r] ? CNT_W'(i_resv[r]) - used_base[r] : '0;
      unused_sum   = unused_sum + SUM_W'(unused[r]);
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
  always_comb begin
    for (int r = 0; r < NUM_REQS; r++) begin
      ok_idle[r]   = free_one && (own[r] || cover_same[r]);
      resv_idle[r] = free_one && own[r];
      for (int a = 0; a < NUM_REQS; a++) begin
        if (a == r) begin
          ok_by[a][r]   = free_two && (own_next[r] || cover_less[r]);
          resv_by[a][r] = free_two && own_next[r];
        end else begin
          ok_by[a][r]   = free_two && (own[r] || (under[a] ? cover_same[r] : cover_less[r]));
          resv_by[a][r] = free_two && own[r];
        end
      end
    end
  end

  assign adm = i_grant & i_head_in_queue;

  // A flag changes with an admission only where the admitter's entry moves
  // it. The admission reaches the select through adm_r, which holds only
  // requesters whose heads went into this queue.
  always_comb begin
    for (int r = 0; r < NUM_REQS; r++) begin
      for (int a = 0; a < NUM_REQS; a++) begin
        ok_change[r][a]   = (ok_by[a][r] != ok_idle[r]);
        resv_change[r][a] = (resv_by[a][r] != resv_idle[r]);
      end
    end
  end

  // Selected by the registered admission. They are reductions because
  // synthesis keeps a loop of ORs as a chain.
  always_comb begin
    for (int r = 0; r < NUM_REQS; r++) begin
      ok[r]   = ok_idle_r[r] ^ |(adm_r & ok_change_r[r]);
      resv[r] = resv_idle_r[r] ^ |(adm_r & resv_change_r[r]);
    end
  end

  assign in_use = held_r || (|adm_r);

  // ===========================================================================
  // Registers
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      adm_r          <= '0;
      retire_valid_r <= 1'b0;
      retire_src_r   <= '0;
      used_r         <= '0;
      total_r        <= '0;
      ok_idle_r      <= '0;
      resv_idle_r    <= '0;
      ok_change_r    <= '0;
      resv_change_r  <= '0;
      held_r         <= 1'b0;
    end else begin
      adm_r          <= adm;
      retire_valid_r <= i_retire_valid;
      retire_src_r   <= i_retire_src;
      used_r         <= used_nxt;
      total_r        <= total_nxt;
      ok_idle_r      <= ok_idle;
      resv_idle_r    <= resv_idle;
      ok_change_r    <= ok_change;
      resv_change_r  <= resv_change;
      held_r         <= (total_base != '0);
    end
  end

  assign o_ok     = ok;
  assign o_resv   = resv;
  assign o_in_use = in_use;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // Total never exceeds the queue and matches the per-requester counts
  a_total_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) total_now <= CNT_W'(ENTRIES));

  a_total_sum :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    total_now == used_now[0] + used_now[1] + used_now[2] + used_now[3] + used_now[4]);

  a_in_use :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_in_use == (total_now != '0));

  // Retires only for entries in use
  a_retire_held :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    retire_valid_r |-> (int'(retire_src_r) < NUM_REQS) && (used_now[retire_src_r] != '0));

  // Admission only with a credit, one requester at a time
  a_adm_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_grant));

  a_adm_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (adm & ~ok) == '0);

  // A requester that holds no entry may take any free one. The flags are
  // clear in the first cycle after reset.
  logic [NUM_REQS-1:0] holds_none;

  always_comb begin
    for (int r = 0; r < NUM_REQS; r++) begin
      holds_none[r] = (used_now[r] == '0);
    end
  end

  a_own_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && (total_now < CNT_W'(ENTRIES)) |-> ((holds_none & ~(ok & resv)) == '0));
`endif

endmodule
