// =============================================================================
// cou_cov_row_queue.sv : row command generator queue cover points
// =============================================================================

module cou_cov_row_queue
  import cou_pkg::*;
#(
    parameter int NUM_ENTRIES = ROW_QUEUE_N
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [NUM_ENTRIES-1:0]                  i_valid,
    input vba_t [NUM_ENTRIES-1:0]                  i_vba,
    input logic [NUM_ENTRIES-1:0][NUM_ENTRIES-1:0] i_older,
    input logic [NUM_ENTRIES-1:0]                  i_pick,
    input logic [NUM_ENTRIES-1:0]                  i_promoted,
    input logic [NUM_ENTRIES-1:0]                  i_block_wait,
    input logic [   NUM_VBAS-1:0]                  i_pending
);

  // A VBA with three or more queued rows, and a pick that passes an older
  // row of its own VBA
  logic three_on_vba;
  logic pass_same_vba;

  always_comb begin
    three_on_vba  = 1'b0;
    pass_same_vba = 1'b0;
    for (int v = 0; v < NUM_VBAS; v++) begin
      int count;
      count = 0;
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        if (i_valid[e] && (i_vba[e] == vba_t'(v))) count++;
      end
      three_on_vba = three_on_vba || (count >= 3);
    end
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      for (int j = 0; j < NUM_ENTRIES; j++) begin
        pass_same_vba = pass_same_vba || (i_pick[e] && i_valid[j] && i_older[e][j]
                                          && (i_vba[j] == i_vba[e]));
      end
    end
  end

  c_row_queue_all_entries :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (&i_valid));
  c_row_queue_vba_three_rows :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) three_on_vba);
  c_row_queue_pass_same_vba :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) pass_same_vba);
  c_row_queue_promoted_pick :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |(i_pick & i_promoted));
  c_row_queue_block_wait :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |(i_valid & i_block_wait));
  c_row_queue_drained :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (i_pending != '0) ##1 (i_pending == '0));

endmodule
