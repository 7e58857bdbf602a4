// =============================================================================
// cou_cov_credit.sv : QoS column-queue credit cover points
// =============================================================================

module cou_cov_credit
  import cou_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [NUM_REQS-1:0] i_head_in_queue,
    input logic [NUM_REQS-1:0] i_ok,
    input logic [NUM_REQS-1:0] i_resv
);

  // A queued head refused for lack of entries, and one taken on its reservation
  c_credit_queue_full_head_held :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |(i_head_in_queue & ~i_ok));
  c_credit_reserved_entry_used :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |(i_head_in_queue & i_ok & i_resv));

endmodule
