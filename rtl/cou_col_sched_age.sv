// =============================================================================
// cou_col_sched_age.sv : admission-order matrices of one entry queue
// =============================================================================

module cou_col_sched_age #(
    parameter int ENTRIES = 64,
    parameter int INDEX_W = $clog2(ENTRIES)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Entry written this cycle becomes the youngest
    input logic               i_alloc_valid,
    input logic [INDEX_W-1:0] i_alloc_idx,
    input logic [ENTRIES-1:0] i_alloc_same_bank,

    // o_older[e][o] = 1 when entry o was admitted before entry e, and
    // o_bank_older[e][o] when it also targets the same bank
    output logic [ENTRIES-1:0][ENTRIES-1:0] o_older,
    output logic [ENTRIES-1:0][ENTRIES-1:0] o_bank_older
);

  logic [ENTRIES-1:0][ENTRIES-1:0] older_r;
  logic [ENTRIES-1:0][ENTRIES-1:0] bank_older_r;
  logic [ENTRIES-1:0]              alloc_oh;

  assign alloc_oh = i_alloc_valid ? (ENTRIES'(1) << i_alloc_idx) : '0;

  // ---------------------------------------------------------------------------
  // Rows and columns
  // ---------------------------------------------------------------------------
  // The new entry's row marks every other entry older, and its column is
  // cleared in every row. Bits of invalid entries are masked by the users.
  // The bank matrix is kept beside the order so that stage 1 needs no bank
  // compare.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      older_r      <= '0;
      bank_older_r <= '0;
    end else if (i_alloc_valid) begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (alloc_oh[e]) begin
          older_r[e]      <= ~alloc_oh;
          bank_older_r[e] <= i_alloc_same_bank & ~alloc_oh;
        end else begin
          older_r[e]      <= older_r[e] & ~alloc_oh;
          bank_older_r[e] <= bank_older_r[e] & ~alloc_oh;
        end
      end
    end
  end

  assign o_older      = older_r;
  assign o_bank_older = bank_older_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_alloc_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc_valid |-> (32'(i_alloc_idx) < ENTRIES));
`endif

endmodule
