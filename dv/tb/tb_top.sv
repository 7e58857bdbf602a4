// =============================================================================
// tb_top.sv : top-level testbench of the channel controller
// =============================================================================

import cou_pkg::*;
import cou_tb_pkg::*;

`include "cou_tests.svh"

module tb_top;

  // ===========================================================================
  // Clocks
  // ===========================================================================
  localparam realtime     CLK_HALF    = 938ps;
  localparam int unsigned PCLK_PERIOD = 10000;
  localparam realtime     PCLK_SKEW   = 3217ps;

  cou_sys_if sys ();

  initial begin
    sys.clk = 1'b0;
    forever #(CLK_HALF) sys.clk = ~sys.clk;
  end

  // The APB clock is asynchronous to the core clock. +PCLK_PS sets its
  // period, and a test may change sys.pclk_ps while it runs.
  initial begin
    int unsigned period = PCLK_PERIOD;
    void'($value$plusargs("PCLK_PS=%d", period));
    sys.pclk_ps = period;
    sys.pclk    = 1'b0;
    #(PCLK_SKEW);
    forever begin
      int unsigned high = sys.pclk_ps / 2;
      #((sys.pclk_ps - high) * 1ps) sys.pclk = 1'b1;
      #(high * 1ps) sys.pclk = 1'b0;
    end
  end

  // ===========================================================================
  // Interfaces
  // ===========================================================================
  cou_axi_if     axi    [NUM_PORTS] (.clk(sys.clk));
  cou_apb_if     apb                (.pclk(sys.pclk));
  cou_phy_bus_if phy    [NUM_PC]    (.clk(sys.clk));
  cou_phyctl_if  phyctl             (.clk(sys.clk));

  assign apb.prst_n = sys.prst_n;

  // ===========================================================================
  // DUT nets
  // ===========================================================================
  logic      [NUM_PORTS-1:0]                 axi_awvalid;
  logic      [NUM_PORTS-1:0]                 axi_awready;
  axi_id_t   [NUM_PORTS-1:0]                 axi_awid;
  axi_addr_t [NUM_PORTS-1:0]                 axi_awaddr;
  logic      [NUM_PORTS-1:0][7:0]            axi_awlen;
  logic      [NUM_PORTS-1:0][2:0]            axi_awsize;
  logic      [NUM_PORTS-1:0][1:0]            axi_awburst;
  logic      [NUM_PORTS-1:0][AXI_USER_W-1:0] axi_awuser;
  logic      [NUM_PORTS-1:0]                 axi_wvalid;
  logic      [NUM_PORTS-1:0]                 axi_wready;
  axi_data_t [NUM_PORTS-1:0]                 axi_wdata;
  axi_strb_t [NUM_PORTS-1:0]                 axi_wstrb;
  logic      [NUM_PORTS-1:0]                 axi_wlast;
  logic      [NUM_PORTS-1:0]                 axi_bvalid;
  logic      [NUM_PORTS-1:0]                 axi_bready;
  axi_id_t   [NUM_PORTS-1:0]                 axi_bid;
  logic      [NUM_PORTS-1:0][1:0]            axi_bresp;
  logic      [NUM_PORTS-1:0]                 axi_arvalid;
  logic      [NUM_PORTS-1:0]                 axi_arready;
  axi_id_t   [NUM_PORTS-1:0]                 axi_arid;
  axi_addr_t [NUM_PORTS-1:0]                 axi_araddr;
  logic      [NUM_PORTS-1:0][7:0]            axi_arlen;
  logic      [NUM_PORTS-1:0][2:0]            axi_arsize;
  logic      [NUM_PORTS-1:0][1:0]            axi_arburst;
  logic      [NUM_PORTS-1:0][AXI_USER_W-1:0] axi_aruser;
  logic      [NUM_PORTS-1:0]                 axi_rvalid;
  logic      [NUM_PORTS-1:0]                 axi_rready;
  axi_id_t   [NUM_PORTS-1:0]                 axi_rid;
  axi_data_t [NUM_PORTS-1:0]                 axi_rdata;
  logic      [NUM_PORTS-1:0][1:0]            axi_rresp;
  logic      [NUM_PORTS-1:0]                 axi_rlast;

  logic       [NUM_PC-1:0][NUM_PHASES-1:0]   phy_cmd_valid;
  cmd_e       [NUM_PC-1:0][NUM_PHASES-1:0]   phy_cmd_kind;
  bank_t      [NUM_PC-1:0][NUM_PHASES-1:0]   phy_cmd_bank;
  row_t       [NUM_PC-1:0][NUM_PHASES-1:0]   phy_cmd_row;
  col_t       [NUM_PC-1:0][NUM_PHASES-1:0]   phy_cmd_col;
  probe_t     [NUM_PC-1:0][NUM_PHASES-1:0]   phy_cmd_probe;
  logic       [NUM_PC-1:0]                   phy_wdata_valid;
  logic       [NUM_PC-1:0]                   phy_wdata_phase;
  phy_data_t  [NUM_PC-1:0]                   phy_wdata;
  word_mask_t [NUM_PC-1:0]                   phy_wmask;
  lane_mask_t [NUM_PC-1:0]                   phy_rdata_valid;
  phy_data_t  [NUM_PC-1:0]                   phy_rdata;

  // ===========================================================================
  // Interface to net wiring
  // ===========================================================================
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_axi
    assign axi_awvalid[p]  = axi[p].awvalid;
    assign axi[p].awready  = axi_awready[p];
    assign axi_awid[p]     = axi[p].awid;
    assign axi_awaddr[p]   = axi[p].awaddr;
    assign axi_awlen[p]    = axi[p].awlen;
    assign axi_awsize[p]   = axi[p].awsize;
    assign axi_awburst[p]  = axi[p].awburst;
    assign axi_awuser[p]   = axi[p].awuser;
    assign axi_wvalid[p]   = axi[p].wvalid;
    assign axi[p].wready   = axi_wready[p];
    assign axi_wdata[p]    = axi[p].wdata;
    assign axi_wstrb[p]    = axi[p].wstrb;
    assign axi_wlast[p]    = axi[p].wlast;
    assign axi[p].bvalid   = axi_bvalid[p];
    assign axi_bready[p]   = axi[p].bready;
    assign axi[p].bid      = axi_bid[p];
    assign axi[p].bresp    = axi_bresp[p];
    assign axi_arvalid[p]  = axi[p].arvalid;
    assign axi[p].arready  = axi_arready[p];
    assign axi_arid[p]     = axi[p].arid;
    assign axi_araddr[p]   = axi[p].araddr;
    assign axi_arlen[p]    = axi[p].arlen;
    assign axi_arsize[p]   = axi[p].arsize;
    assign axi_arburst[p]  = axi[p].arburst;
    assign axi_aruser[p]   = axi[p].aruser;
    assign axi[p].rvalid   = axi_rvalid[p];
    assign axi_rready[p]   = axi[p].rready;
    assign axi[p].rid      = axi_rid[p];
    assign axi[p].rdata    = axi_rdata[p];
    assign axi[p].rresp    = axi_rresp[p];
    assign axi[p].rlast    = axi_rlast[p];
  end

  for (genvar pc = 0; pc < NUM_PC; pc++) begin : g_phy
    assign phy[pc].cmd_valid   = phy_cmd_valid[pc];
    assign phy[pc].cmd_kind    = phy_cmd_kind[pc];
    assign phy[pc].cmd_bank    = phy_cmd_bank[pc];
    assign phy[pc].cmd_row     = phy_cmd_row[pc];
    assign phy[pc].cmd_col     = phy_cmd_col[pc];
    assign phy[pc].cmd_probe   = phy_cmd_probe[pc];
    assign phy[pc].wdata_valid = phy_wdata_valid[pc];
    assign phy[pc].wdata_phase = phy_wdata_phase[pc];
    assign phy[pc].wdata       = phy_wdata[pc];
    assign phy[pc].wmask       = phy_wmask[pc];
    assign phy_rdata_valid[pc] = phy[pc].rdata_valid;
    assign phy_rdata[pc]       = phy[pc].rdata;
  end

  // ===========================================================================
  // Wait classes of port 0's reads, with +ROW_WAIT_MON
  // ===========================================================================
  cou_row_wait_mon #(
    .PORT(0)
  ) u_row_wait_mon (
    .i_clk  (sys.clk),
    .i_rst_n(sys.rst_n)
  );

  // ===========================================================================
  // Read service per port at the AXI ports, with +SHARE_MON
  // ===========================================================================
  cou_share_mon u_share_mon (
    .i_clk    (sys.clk),
    .i_rst_n  (sys.rst_n),
    .i_arvalid(axi_arvalid),
    .i_arready(axi_arready),
    .i_arid   (axi_arid),
    .i_araddr (axi_araddr),
    .i_arlen  (axi_arlen),
    .i_arsize (axi_arsize),
    .i_arburst(axi_arburst),
    .i_aruser (axi_aruser),
    .i_rvalid (axi_rvalid),
    .i_rready (axi_rready),
    .i_rid    (axi_rid),
    .i_rlast  (axi_rlast)
  );

  // ===========================================================================
  // Row start and 64-byte read bounds, in every test
  // ===========================================================================
  cou_bound_mon u_bound_mon (
    .i_clk      (sys.clk),
    .i_rst_n    (sys.rst_n),
    .i_pclk     (sys.pclk),
    .i_arvalid  (axi_arvalid),
    .i_arready  (axi_arready),
    .i_arid     (axi_arid),
    .i_araddr   (axi_araddr),
    .i_arlen    (axi_arlen),
    .i_arsize   (axi_arsize),
    .i_arburst  (axi_arburst),
    .i_aruser   (axi_aruser),
    .i_rvalid   (axi_rvalid),
    .i_rready   (axi_rready),
    .i_rid      (axi_rid),
    .i_rresp    (axi_rresp),
    .i_rlast    (axi_rlast),
    .i_awvalid  (axi_awvalid),
    .i_awready  (axi_awready),
    .i_awid     (axi_awid),
    .i_awaddr   (axi_awaddr),
    .i_awlen    (axi_awlen),
    .i_awsize   (axi_awsize),
    .i_awburst  (axi_awburst),
    .i_awuser   (axi_awuser),
    .i_wvalid   (axi_wvalid),
    .i_wready   (axi_wready),
    .i_wstrb    (axi_wstrb),
    .i_wlast    (axi_wlast),
    .i_bvalid   (axi_bvalid),
    .i_bready   (axi_bready),
    .i_bid      (axi_bid),
    .i_bresp    (axi_bresp),
    .i_cmd_valid(phy_cmd_valid),
    .i_cmd_kind (phy_cmd_kind),
    .i_cmd_bank (phy_cmd_bank),
    .i_cmd_row  (phy_cmd_row),
    .i_cmd_col  (phy_cmd_col),
    .i_cmd_probe(phy_cmd_probe),
    .i_psel     (apb.psel),
    .i_penable  (apb.penable),
    .i_pwrite   (apb.pwrite),
    .i_paddr    (apb.paddr),
    .i_pwdata   (apb.pwdata),
    .i_prdata   (apb.prdata),
    .i_pready   (apb.pready),
    .i_pslverr  (apb.pslverr)
  );

  // ===========================================================================
  // Design under test
  // ===========================================================================
  cou_hbmc dut (
    .i_clk            (sys.clk),
    .i_rst_n          (sys.rst_n),
    .i_pclk           (sys.pclk),
    .i_prst_n         (sys.prst_n),
    .i_axi_awvalid    (axi_awvalid),
    .o_axi_awready    (axi_awready),
    .i_axi_awid       (axi_awid),
    .i_axi_awaddr     (axi_awaddr),
    .i_axi_awlen      (axi_awlen),
    .i_axi_awsize     (axi_awsize),
    .i_axi_awburst    (axi_awburst),
    .i_axi_awuser     (axi_awuser),
    .i_axi_wvalid     (axi_wvalid),
    .o_axi_wready     (axi_wready),
    .i_axi_wdata      (axi_wdata),
    .i_axi_wstrb      (axi_wstrb),
    .i_axi_wlast      (axi_wlast),
    .o_axi_bvalid     (axi_bvalid),
    .i_axi_bready     (axi_bready),
    .o_axi_bid        (axi_bid),
    .o_axi_bresp      (axi_bresp),
    .i_axi_arvalid    (axi_arvalid),
    .o_axi_arready    (axi_arready),
    .i_axi_arid       (axi_arid),
    .i_axi_araddr     (axi_araddr),
    .i_axi_arlen      (axi_arlen),
    .i_axi_arsize     (axi_arsize),
    .i_axi_arburst    (axi_arburst),
    .i_axi_aruser     (axi_aruser),
    .o_axi_rvalid     (axi_rvalid),
    .i_axi_rready     (axi_rready),
    .o_axi_rid        (axi_rid),
    .o_axi_rdata      (axi_rdata),
    .o_axi_rresp      (axi_rresp),
    .o_axi_rlast      (axi_rlast),
    .i_apb_psel       (apb.psel),
    .i_apb_penable    (apb.penable),
    .i_apb_pwrite     (apb.pwrite),
    .i_apb_paddr      (apb.paddr),
    .i_apb_pwdata     (apb.pwdata),
    .o_apb_prdata     (apb.prdata),
    .o_apb_pready     (apb.pready),
    .o_apb_pslverr    (apb.pslverr),
    .o_phy_cmd_valid  (phy_cmd_valid),
    .o_phy_cmd_kind   (phy_cmd_kind),
    .o_phy_cmd_bank   (phy_cmd_bank),
    .o_phy_cmd_row    (phy_cmd_row),
    .o_phy_cmd_col    (phy_cmd_col),
    .o_phy_cmd_probe  (phy_cmd_probe),
    .o_phy_wdata_valid(phy_wdata_valid),
    .o_phy_wdata_phase(phy_wdata_phase),
    .o_phy_wdata      (phy_wdata),
    .o_phy_wmask      (phy_wmask),
    .i_phy_rdata_valid(phy_rdata_valid),
    .i_phy_rdata      (phy_rdata),
    .o_phyctl_valid   (phyctl.valid),
    .o_phyctl_pc      (phyctl.pc),
    .o_phyctl_sel     (phyctl.sel),
    .o_phyctl_index   (phyctl.index),
    .o_phyctl_value   (phyctl.value),
    .o_irq            (sys.irq)
  );

  // ===========================================================================
  // Test sequence
  // ===========================================================================
  cou_env env;

  initial begin
    string name;
    if (!$value$plusargs("TEST=%s", name)) begin
      $fatal(1, "TEST FAILED: no +TEST=<name> given");
    end
    if ($test$plusargs("VERBOSE")) tb_verbose = 1;
    env = new(sys, axi[0], axi[1], axi[2], axi[3], apb, phy[0], phy[1], phyctl);
    env.start();
    tb_info("tb_top", $sformatf("running %s from cycle %0d", name, env.cycle));
    run_test(env, name);
    env.final_check();
    if (tb_error_count == 0) begin
      $display("TEST PASSED: %s, %0d cycles", name, env.cycle);
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %s, %0d errors", name, tb_error_count);
    end
  end

endmodule
