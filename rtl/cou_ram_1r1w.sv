// =============================================================================
// cou_ram_1r1w.sv : one-read one-write RAM wrapper
// =============================================================================

module cou_ram_1r1w #(
    parameter int DEPTH  = 128,
    parameter int WIDTH  = 512,
    parameter int ADDR_W = $clog2(DEPTH)
) (
    input logic i_clk,

    // Write port
    input logic              i_we,
    input logic [ADDR_W-1:0] i_waddr,
    input logic [ WIDTH-1:0] i_wdata,

    // Read port, data one cycle after the address
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata
);

  // ---------------------------------------------------------------------------
  // Implementation choice
  // ---------------------------------------------------------------------------
  // COU_RAM_MACROS is defined by the ASAP7 synthesis flow only. Simulation,
  // lint, elaboration and formal keep the behavioural array, because the
  // register-file macros have no functional model.
`ifdef COU_RAM_MACROS
  localparam int MACRO_MIN_BITS = 4096;
  localparam bit MAP_MACRO = (DEPTH * WIDTH >= MACRO_MIN_BITS);
`else
  localparam bit MAP_MACRO = 1'b0;
`endif

  if (!MAP_MACRO) begin : g_flop
    logic [WIDTH-1:0] mem_r[DEPTH];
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
  end

`ifdef COU_RAM_MACROS
  // ---------------------------------------------------------------------------
  // Register-file macro tiling
  // ---------------------------------------------------------------------------
  // DEPTH x WIDTH is split into rows of MACRO_DEPTH words and columns of
  // MACRO_WIDTH bits. The last row and column may be partly unused. The
  // macros are assumed to hold rdata_out while ren_in is low, as rdata_r
  // does above. The write mask is tied on because every write is a full word.
  if (MAP_MACRO) begin : g_macro
    localparam int MACRO_DEPTH = (DEPTH > 64) ? 128 : ((DEPTH > 32) ? 64 : 32);
    localparam int MACRO_WIDTH = (MACRO_DEPTH == 32) ? 46 : 64;
    localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int NUM_ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int NUM_COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROW_SEL_W = (NUM_ROWS > 1) ? $clog2(NUM_ROWS) : 1;
    localparam int PAD_W = NUM_COLS * MACRO_WIDTH;

    logic [   ROW_SEL_W-1:0] write_row;
    logic [   ROW_SEL_W-1:0] read_row;
    logic [   ROW_SEL_W-1:0] read_row_r;
    logic [MACRO_ADDR_W-1:0] macro_waddr;
    logic [MACRO_ADDR_W-1:0] macro_raddr;
    logic [       PAD_W-1:0] wdata_pad;
    logic [    NUM_ROWS-1:0] row_we;
    logic [    NUM_ROWS-1:0] row_re;
    logic [       PAD_W-1:0] row_rdata   [NUM_ROWS];

    // Address split
    assign write_row   = ROW_SEL_W'(32'(i_waddr) >> MACRO_ADDR_W);
    assign read_row    = ROW_SEL_W'(32'(i_raddr) >> MACRO_ADDR_W);
    assign macro_waddr = MACRO_ADDR_W'(i_waddr);
    assign macro_raddr = MACRO_ADDR_W'(i_raddr);
    assign wdata_pad   = PAD_W'(i_wdata);

    for (genvar row = 0; row < NUM_ROWS; row++) begin : g_row
      assign row_we[row] = i_we && (write_row == ROW_SEL_W'(row));
      assign row_re[row] = i_re && (read_row == ROW_SEL_W'(row));

      for (genvar col = 0; col < NUM_COLS; col++) begin : g_col
        if (MACRO_DEPTH == 128) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .wclk     (i_clk),
              .wen_in   (row_we[row]),
              .waddr_in (macro_waddr),
              .wdata_in (wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .rclk     (i_clk),
              .ren_in   (row_re[row]),
              .raddr_in (macro_raddr),
              .rdata_out(row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO_DEPTH == 64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .wclk     (i_clk),
              .wen_in   (row_we[row]),
              .waddr_in (macro_waddr),
              .wdata_in (wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .rclk     (i_clk),
              .ren_in   (row_re[row]),
              .raddr_in (macro_raddr),
              .rdata_out(row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .wclk     (i_clk),
              .wen_in   (row_we[row]),
              .waddr_in (macro_waddr),
              .wdata_in (wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .rclk     (i_clk),
              .ren_in   (row_re[row]),
              .raddr_in (macro_raddr),
              .rdata_out(row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

    // Read row select, aligned with the macro output
    always_ff @(posedge i_clk) begin
      if (i_re) begin
        read_row_r <= read_row;
      end
    end

    assign o_rdata = WIDTH'(row_rdata[read_row_r]);
  end
`endif

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_waddr_range :
  assert property (@(posedge i_clk) i_we |-> (32'(i_waddr) < DEPTH));
  a_raddr_range :
  assert property (@(posedge i_clk) i_re |-> (32'(i_raddr) < DEPTH));
`endif

endmodule
