// =============================================================================
// cou_axi_port_beat.sv : next AXI beat address within a page
// =============================================================================

module cou_axi_port_beat
  import cou_pkg::*;
#(
    parameter int PAGE_W  = 12,
    parameter int BLOCK_W = 6
) (
    input logic [PAGE_W-1:0] i_addr,
    input logic [       3:0] i_wrap_len,
    input logic [       2:0] i_size,
    input logic [       1:0] i_burst,

    output logic [PAGE_W-1:0] o_next,
    output logic              o_new_block
);

  logic [PAGE_W-1:0] step;
  logic [PAGE_W-1:0] aligned;
  logic [PAGE_W-1:0] wrap_mask;
  logic [PAGE_W-1:0] incremented;

  assign step        = PAGE_W'(1) << i_size;
  assign aligned     = i_addr & ~(step - PAGE_W'(1));
  assign incremented = aligned + step;

  // Window of (len + 1) << size bytes, at most 1 KB for a legal WRAP
  assign wrap_mask   = ((PAGE_W'(i_wrap_len) + PAGE_W'(1)) << i_size) - PAGE_W'(1);

  always_comb begin
    case (i_burst)
      BURST_INCR: o_next = incremented;
      BURST_WRAP: o_next = (i_addr & ~wrap_mask) | (incremented & wrap_mask);
      default:    o_next = i_addr;
    endcase
  end

  assign o_new_block = (o_next[PAGE_W-1:BLOCK_W] != i_addr[PAGE_W-1:BLOCK_W]);

endmodule
