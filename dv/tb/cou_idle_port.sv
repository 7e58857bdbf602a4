// =============================================================================
// cou_idle_port.sv : return-space wait of one port for the idle monitors
// =============================================================================

module cou_idle_port
  import cou_pkg::*;
#(
    parameter int PORT = 0
) (
    input logic i_clk,
    input logic i_arvalid,
    input logic i_arready,
    input logic i_ar_pc
);

  // An AR held at the ring check of its pseudo-channel. Written on the
  // falling edge, so the pseudo-channel monitors read it on the next rising
  // edge as a value of the same cycle.
  always @(negedge i_clk) begin
    for (int pc = 0; pc < NUM_PC; pc++) begin
      cou_idle_pkg::space_wait[PORT][pc] = i_arvalid && !i_arready && (i_ar_pc == 1'(pc));
    end
  end

endmodule
