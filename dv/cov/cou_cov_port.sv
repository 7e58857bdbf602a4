// =============================================================================
// cou_cov_port.sv : SLVERR cover points of one AXI port
// =============================================================================

module cou_cov_port
  import cou_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input partition_t i_partition,

    // Address channels
    input logic                       i_awvalid,
    input logic                       i_awready,
    input axi_addr_t                  i_awaddr,
    input logic      [           7:0] i_awlen,
    input logic      [           2:0] i_awsize,
    input logic      [           1:0] i_awburst,
    input logic      [AXI_USER_W-1:0] i_awuser,
    input logic                       i_arvalid,
    input logic                       i_arready,
    input axi_addr_t                  i_araddr,
    input logic      [           7:0] i_arlen,
    input logic      [           2:0] i_arsize,
    input logic      [           1:0] i_arburst,
    input logic      [AXI_USER_W-1:0] i_aruser,

    // Responses
    input logic                    i_bvalid,
    input logic                    i_bready,
    input logic [             1:0] i_bresp,
    input logic                    i_rvalid,
    input logic                    i_rready,
    input logic [             1:0] i_rresp,
    input logic [    NUM_PC-1:0]   i_rb_valid,
    input logic [    NUM_PC-1:0]   i_rb_err
);

  // ===========================================================================
  // Error causes, decoded from the address map of the specification
  // ===========================================================================
  typedef struct packed {
    logic illegal;
    logic maint;
    logic pc_mask;
    logic bank_range;
  } cause_t;

  function automatic cause_t decode(axi_addr_t addr, logic [7:0] len, logic [2:0] size,
                                    logic [1:0] burst, logic user, partition_t part);
    cause_t     c;
    logic [15:0] span;
    logic [15:0] first;
    logic [15:0] last;
    logic        row;
    logic        wrap_len;
    bank_t       bank_a;
    bank_t       bank_b;
    logic        single;
    logic        use_a;
    logic        use_b;
    span     = 16'((int'(len) + 1) << size);
    first    = 16'(addr[11:0]) & ~16'((1 << size) - 1);
    last     = first + 16'(int'(len) << size);
    wrap_len = (len == 8'd1) || (len == 8'd3) || (len == 8'd7) || (len == 8'd15);
    c.illegal = (size > 3'd6) || (burst == 2'b11)
             || ((burst == 2'b00) && (len > 8'd15))
             || ((burst == 2'b10) && (!wrap_len || (addr[11:0] & 12'((1 << size) - 1)) != '0))
             || ((burst == 2'b01) && (last > 16'hFFF));
    row    = user && (addr[11:0] == '0) && (len == 8'd63) && (size == 3'd6) && (burst == 2'b01);
    single = (burst != 2'b01 && burst != 2'b10) || (span <= 16'd64 && first[11:6] == last[11:6]);
    bank_a = {addr[15], 1'b0, addr[14:13]};
    bank_b = bank_a + 4'd4;
    use_a  = row || !single || !addr[6];
    use_b  = row || !single || addr[6];
    c.maint      = (addr[29:16] == '1) && (addr[15:13] == 3'd7);
    c.pc_mask    = !part.pc_mask[addr[12]];
    c.bank_range = (use_a && ((bank_a < part.bank_lo) || (bank_a > part.bank_hi)))
                || (use_b && ((bank_b < part.bank_lo) || (bank_b > part.bank_hi)));
    return c;
  endfunction

  cause_t aw_cause;
  cause_t ar_cause;
  logic   aw_fire;
  logic   ar_fire;

  assign aw_cause = decode(i_awaddr, i_awlen, i_awsize, i_awburst, i_awuser[0], i_partition);
  assign ar_cause = decode(i_araddr, i_arlen, i_arsize, i_arburst, i_aruser[0], i_partition);
  assign aw_fire  = i_awvalid && i_awready;
  assign ar_fire  = i_arvalid && i_arready;

  // ===========================================================================
  // SLVERR causes
  // ===========================================================================
  c_slverr_read_illegal_burst :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ar_fire && ar_cause.illegal);
  c_slverr_read_maint_region :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    ar_fire && !ar_cause.illegal && ar_cause.maint);
  c_slverr_read_pc_mask :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    ar_fire && !ar_cause.illegal && !ar_cause.maint && ar_cause.pc_mask);
  c_slverr_read_bank_range :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    ar_fire && !ar_cause.illegal && !ar_cause.maint && !ar_cause.pc_mask && ar_cause.bank_range);
  c_slverr_write_illegal_burst :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) aw_fire && aw_cause.illegal);
  c_slverr_write_maint_region :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    aw_fire && !aw_cause.illegal && aw_cause.maint);
  c_slverr_write_pc_mask :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    aw_fire && !aw_cause.illegal && !aw_cause.maint && aw_cause.pc_mask);
  c_slverr_write_bank_range :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    aw_fire && !aw_cause.illegal && !aw_cause.maint && !aw_cause.pc_mask && aw_cause.bank_range);
  c_slverr_read_ecc_uncorrected :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |(i_rb_valid & i_rb_err));
  c_slverr_r_beat :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rvalid && i_rready && (i_rresp == RESP_SLVERR));
  c_slverr_b :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_bvalid && i_bready && (i_bresp == RESP_SLVERR));

endmodule
