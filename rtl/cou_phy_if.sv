// =============================================================================
// cou_phy_if.sv : registered command and write-data outputs to the PHY
// =============================================================================

module cou_phy_if
  import cou_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Granted commands and launched write data
    input issued_cmd_t [NUM_PHASES-1:0] i_issued,
    input logic                         i_wdata_valid,
    input logic                         i_wdata_phase,
    input phy_data_t                    i_wdata,
    input word_mask_t                   i_wmask,

    // PHY command phases
    output logic  [NUM_PHASES-1:0] o_phy_cmd_valid,
    output cmd_e  [NUM_PHASES-1:0] o_phy_cmd_kind,
    output bank_t [NUM_PHASES-1:0] o_phy_cmd_bank,
    output row_t  [NUM_PHASES-1:0] o_phy_cmd_row,
    output col_t  [NUM_PHASES-1:0] o_phy_cmd_col,
    output probe_t [NUM_PHASES-1:0] o_phy_cmd_probe,

    // PHY write data
    output logic       o_phy_wdata_valid,
    output logic       o_phy_wdata_phase,
    output phy_data_t  o_phy_wdata,
    output word_mask_t o_phy_wmask
);

  localparam issued_cmd_t IDLE_CMD = '{valid: 1'b0, kind: CMD_NOP, default: '0};

  // ===========================================================================
  // Signals
  // ===========================================================================
  issued_cmd_t [NUM_PHASES-1:0] cmd_r;
  issued_cmd_t [NUM_PHASES-1:0] cmd_nxt;
  logic                         wdata_valid_r;
  logic                         wdata_phase_r;
  phy_data_t                    wdata_r;
  word_mask_t                   wmask_r;

  // ===========================================================================
  // Command phases
  // ===========================================================================
  always_comb begin
    for (int p = 0; p < NUM_PHASES; p++) begin
      cmd_nxt[p] = i_issued[p].valid ? i_issued[p] : IDLE_CMD;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_r <= {NUM_PHASES{IDLE_CMD}};
    end else begin
      cmd_r <= cmd_nxt;
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PHASES; p++) begin
      o_phy_cmd_valid[p] = cmd_r[p].valid;
      o_phy_cmd_kind[p]  = cmd_r[p].kind;
      o_phy_cmd_bank[p]  = cmd_r[p].bank;
      o_phy_cmd_row[p]   = cmd_r[p].row;
      o_phy_cmd_col[p]   = cmd_r[p].col;
      o_phy_cmd_probe[p] = cmd_r[p].probe;
    end
  end

  // ===========================================================================
  // Write data
  // ===========================================================================
  // The data flops are reset too, so the PHY never sees unknown data.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wdata_valid_r <= 1'b0;
      wdata_phase_r <= 1'b0;
      wdata_r       <= '0;
      wmask_r       <= '0;
    end else begin
      wdata_valid_r <= i_wdata_valid;
      wdata_phase_r <= i_wdata_phase;
      wdata_r       <= i_wdata;
      wmask_r       <= i_wmask;
    end
  end

  assign o_phy_wdata_valid = wdata_valid_r;
  assign o_phy_wdata_phase = wdata_phase_r;
  assign o_phy_wdata       = wdata_r;
  assign o_phy_wmask       = wmask_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  for (genvar p = 0; p < NUM_PHASES; p++) begin : g_phase_check
    a_idle_is_nop :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_phy_cmd_valid[p] |-> (o_phy_cmd_kind[p] == CMD_NOP));
    a_cmd_known :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
        {o_phy_cmd_valid[p], o_phy_cmd_kind[p]}
    ));
  end

  a_wdata_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_phy_wdata_valid, o_phy_wdata_phase}
  ));
  a_one_col :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(o_phy_cmd_valid[0] && o_phy_cmd_valid[1]
      && (o_phy_cmd_kind[0] inside {CMD_RD, CMD_RDA, CMD_WR, CMD_WRA})
      && (o_phy_cmd_kind[1] inside {CMD_RD, CMD_RDA, CMD_WR, CMD_WRA})));
`endif

endmodule
