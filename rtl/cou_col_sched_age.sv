// =============================================================================
// cou_col_sched_age.sv : admission order of one entry queue
// =============================================================================

module cou_col_sched_age
  import cou_pkg::*;
#(
    parameter int ENTRIES = 64,
    parameter int INDEX_W = $clog2(ENTRIES)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Entry written this cycle becomes the youngest
    input logic               i_alloc_valid,
    input logic [INDEX_W-1:0] i_alloc_idx,

    // Bank of every entry
    input bank_t [ENTRIES-1:0] i_bank,

    // o_older[e][o] = 1 when entry o was admitted before entry e, and
    // o_bank_older[e][o] when it also targets the same bank
    output logic [ENTRIES-1:0][ENTRIES-1:0] o_older,
    output logic [ENTRIES-1:0][ENTRIES-1:0] o_bank_older
);

  localparam int PAIRS = ENTRIES * (ENTRIES - 1) / 2;

  // Bit of the pair (e, o) with e < o
  function automatic int pair(int e, int o);
    return e * ENTRIES - (e * (e + 1)) / 2 + (o - e - 1);
  endfunction

  logic [  PAIRS-1:0]              later_r;
  logic [ENTRIES-1:0]              alloc_oh;
  logic [ENTRIES-1:0][ENTRIES-1:0] same_bank;

  assign alloc_oh = i_alloc_valid ? (ENTRIES'(1) << i_alloc_idx) : '0;

  // ---------------------------------------------------------------------------
  // Pair order
  // ---------------------------------------------------------------------------
  // Only one bit is kept per pair of entries: later_r of (e, o), e < o, is
  // set when e was admitted after o. The new entry is later than every
  // other. A pair with an invalid entry holds a stale bit that the users
  // mask.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      later_r <= '0;
    end else if (i_alloc_valid) begin
      for (int e = 0; e < ENTRIES; e++) begin
        for (int o = e + 1; o < ENTRIES; o++) begin
          if (alloc_oh[e] || alloc_oh[o]) begin
            later_r[pair(e, o)] <= alloc_oh[e];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Full and same-bank order
  // ---------------------------------------------------------------------------
  // The bank compare starts from the entry flops, beside the selection
  // masks, so it adds no depth to stage 1.
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      same_bank[e][e] = 1'b0;
      o_older[e][e]   = 1'b0;
      for (int o = e + 1; o < ENTRIES; o++) begin
        same_bank[e][o] = (i_bank[e] == i_bank[o]);
        same_bank[o][e] = same_bank[e][o];
        o_older[e][o]   = later_r[pair(e, o)];
        o_older[o][e]   = !later_r[pair(e, o)];
      end
    end
    o_bank_older = o_older & same_bank;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_alloc_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc_valid |-> (32'(i_alloc_idx) < ENTRIES));
`endif

endmodule
