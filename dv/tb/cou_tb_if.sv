// =============================================================================
// cou_tb_if.sv : testbench interfaces for the channel controller
// =============================================================================

// =============================================================================
// Clocks, resets and interrupt
// =============================================================================
interface cou_sys_if;
  logic clk;
  logic pclk;
  logic rst_n;
  logic prst_n;
  logic irq;

  // APB clock period in ps, read at every rising edge
  int unsigned pclk_ps;
endinterface

// =============================================================================
// One AXI4 port
// =============================================================================
interface cou_axi_if
  import cou_pkg::*;
(
  input logic clk
);
  logic                  awvalid;
  logic                  awready;
  axi_id_t               awid;
  axi_addr_t             awaddr;
  logic [7:0]            awlen;
  logic [2:0]            awsize;
  logic [1:0]            awburst;
  logic [AXI_USER_W-1:0] awuser;

  logic                  wvalid;
  logic                  wready;
  axi_data_t             wdata;
  axi_strb_t             wstrb;
  logic                  wlast;

  logic                  bvalid;
  logic                  bready;
  axi_id_t               bid;
  logic [1:0]            bresp;

  logic                  arvalid;
  logic                  arready;
  axi_id_t               arid;
  axi_addr_t             araddr;
  logic [7:0]            arlen;
  logic [2:0]            arsize;
  logic [1:0]            arburst;
  logic [AXI_USER_W-1:0] aruser;

  logic                  rvalid;
  logic                  rready;
  axi_id_t               rid;
  axi_data_t             rdata;
  logic [1:0]            rresp;
  logic                  rlast;
endinterface

// =============================================================================
// APB
// =============================================================================
interface cou_apb_if
  import cou_pkg::*;
(
  input logic pclk
);
  logic                  prst_n;
  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [APB_DATA_W-1:0] prdata;
  logic                  pready;
  logic                  pslverr;
endinterface

// =============================================================================
// PHY data and command port of one pseudo-channel
// =============================================================================
interface cou_phy_bus_if
  import cou_pkg::*;
(
  input logic clk
);
  logic [NUM_PHASES-1:0]  cmd_valid;
  cmd_e [NUM_PHASES-1:0]  cmd_kind;
  bank_t [NUM_PHASES-1:0] cmd_bank;
  row_t [NUM_PHASES-1:0]  cmd_row;
  col_t [NUM_PHASES-1:0]  cmd_col;
  probe_t [NUM_PHASES-1:0] cmd_probe;

  logic                   wdata_valid;
  logic                   wdata_phase;
  phy_data_t              wdata;
  word_mask_t             wmask;

  lane_mask_t             rdata_valid;
  phy_data_t              rdata;
endinterface

// =============================================================================
// PHY control port (channel level)
// =============================================================================
interface cou_phyctl_if
  import cou_pkg::*;
(
  input logic clk
);
  logic                      valid;
  logic                      pc;
  phyctl_sel_e               sel;
  logic [PHYCTL_INDEX_W-1:0] index;
  logic [PHYCTL_VALUE_W-1:0] value;
endinterface
