// =============================================================================
// cou_ram_1r1w.sv : one-read one-write RAM wrapper, behavioural model
// =============================================================================

module cou_ram_1r1w #(
  parameter int DEPTH  = 128,
  parameter int WIDTH  = 512,
  parameter int ADDR_W = $clog2(DEPTH)
) (
  input  logic               i_clk,

  // Write port
  input  logic               i_we,
  input  logic [ADDR_W-1:0]  i_waddr,
  input  logic [WIDTH-1:0]   i_wdata,

  // Read port, data one cycle after the address
  input  logic               i_re,
  input  logic [ADDR_W-1:0]  i_raddr,
  output logic [WIDTH-1:0]   o_rdata
);

  logic [WIDTH-1:0] mem_r [DEPTH];
  logic [WIDTH-1:0] rdata_r;

  // Storage
  always_ff @(posedge i_clk) begin
    if (i_we) begin
      mem_r[i_waddr] <= i_wdata;
    end
  end

  // A read of the address written in the same cycle returns the old data,
  // as the register-file macros do.
  always_ff @(posedge i_clk) begin
    if (i_re) begin
      rdata_r <= mem_r[i_raddr];
    end
  end

  assign o_rdata = rdata_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_waddr_range : assert property (@(posedge i_clk) i_we |-> (32'(i_waddr) < DEPTH));
  a_raddr_range : assert property (@(posedge i_clk) i_re |-> (32'(i_raddr) < DEPTH));
`endif

endmodule
