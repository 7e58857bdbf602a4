// =============================================================================
// cou_axi_port_fifo.sv : flop FIFO with registered occupancy
// =============================================================================

module cou_axi_port_fifo #(
    parameter int  DEPTH    = 4,
    parameter type T        = logic,
    parameter bit  HEAD_REG = 1'b0,
    parameter int  COUNT_W  = $clog2(DEPTH + 1),
    parameter int  PTR_W    = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_push,
    input T     i_data,
    input logic i_pop,

    output T     o_head,
    output T     o_kept,
    output T     o_next,
    output logic o_empty,
    output logic o_full
);

  T                   mem_r    [DEPTH];
  logic [  PTR_W-1:0] rd_ptr_r;
  logic [  PTR_W-1:0] wr_ptr_r;
  logic [COUNT_W-1:0] count_r;

  function automatic logic [PTR_W-1:0] ptr_next(logic [PTR_W-1:0] ptr);
    return (32'(ptr) == DEPTH - 1) ? '0 : ptr + PTR_W'(1);
  endfunction

  // Storage
  always_ff @(posedge i_clk) begin
    if (i_push) begin
      mem_r[wr_ptr_r] <= i_data;
    end
  end

  // Pointers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ptr_r <= '0;
      wr_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (i_push) begin
        wr_ptr_r <= ptr_next(wr_ptr_r);
      end
      if (i_pop) begin
        rd_ptr_r <= ptr_next(rd_ptr_r);
      end
      count_r <= count_r + COUNT_W'(i_push) - COUNT_W'(i_pop);
    end
  end

  // Head
  //
  // With HEAD_REG the head is kept in a register of its own, loaded with
  // the entry that will be at the head in the next cycle, so o_head leaves a
  // flop rather than the read select. Both candidates are prepared ahead of
  // the pop, which only selects one.
  if (HEAD_REG) begin : g_head_reg
    T head_r;

    always_ff @(posedge i_clk) begin
      head_r <= i_pop ? o_next : o_kept;
    end

    assign o_head = head_r;
  end else begin : g_head_mem
    assign o_head = mem_r[rd_ptr_r];
  end

  // Head of the next cycle without and with a pop
  assign o_kept  = (count_r == '0) ? i_data : o_head;
  assign o_next  = (32'(count_r) == 1) ? i_data : mem_r[ptr_next(rd_ptr_r)];

  assign o_empty = (count_r == '0);
  assign o_full  = (32'(count_r) == DEPTH);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
`ifndef SYNTHESIS
  a_no_overflow  : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_push |-> (!o_full || i_pop));
  a_no_underflow : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pop |-> !o_empty);
  a_count_range  : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(count_r) <= DEPTH);
  a_head_entry   : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_empty |-> (o_head == mem_r[rd_ptr_r]));
`endif
// verilog_format: on

endmodule
