// =============================================================================
// cou_col_sched_oldest.sv : oldest member of a masked entry set
// =============================================================================

module cou_col_sched_oldest #(
    parameter int ENTRIES = 64
) (
    input  logic [ENTRIES-1:0]              i_mask,
    input  logic [ENTRIES-1:0][ENTRIES-1:0] i_older,
    output logic [ENTRIES-1:0]              o_first
);

  // An entry wins when no other member of the set is older. With the order
  // restricted to one bank this yields one winner per bank.
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      o_first[e] = i_mask[e] && !(|(i_mask & i_older[e]));
    end
  end

endmodule
