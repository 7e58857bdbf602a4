// =============================================================================
// cou_axi_port_sva.sv : firewall assertions on the port request queues
// =============================================================================

module cou_axi_port_sva
  import cou_pkg::*;
(
  input logic                    i_clk,
  input logic                    i_rst_n,
  input partition_t              i_partition,
  input logic                    i_arvalid,
  input logic                    i_arready,
  input logic                    i_rvalid,
  input logic                    i_rready,
  input logic                    i_rlast,
  input logic                    i_awvalid,
  input logic                    i_awready,
  input logic                    i_bvalid,
  input logic                    i_bready,
  input logic       [NUM_PC-1:0] i_req_valid,
  input req_t       [NUM_PC-1:0] i_req
);

  localparam int OUTSTANDING_W = BURST_W + 2;

  function automatic logic bank_inside(bank_t bank);
    return (bank >= i_partition.bank_lo) && (bank <= i_partition.bank_hi);
  endfunction

  function automatic logic req_inside(req_t req);
    if (req.row) begin
      return bank_inside(vba_bank_a(bank_vba(req.bank))) &&
          bank_inside(vba_bank_a(bank_vba(req.bank)) + bank_t'(4));
    end
    return bank_inside(req.bank);
  endfunction

  function automatic logic req_maint(req_t req);
    return (req.row_addr == '1) && (bank_vba(req.bank) == vba_t'(NUM_VBAS - 1));
  endfunction

  // ---------------------------------------------------------------------------
  // Partition in force
  // ---------------------------------------------------------------------------
  // A burst is judged at its handshake, so after a partition write the check
  // waits until every burst accepted before it has completed.
  logic       [OUTSTANDING_W-1:0] outstanding_r;
  partition_t                     partition_r;
  logic                           stale_r;
  logic                           changed;

  assign changed = (i_partition != partition_r);

  always_ff @(posedge i_clk) begin
    partition_r <= i_partition;
    if (!i_rst_n) begin
      outstanding_r <= '0;
      stale_r       <= 1'b0;
    end else begin
      outstanding_r <= outstanding_r
                     + OUTSTANDING_W'(i_arvalid && i_arready)
                     + OUTSTANDING_W'(i_awvalid && i_awready)
                     - OUTSTANDING_W'(i_rvalid && i_rready && i_rlast)
                     - OUTSTANDING_W'(i_bvalid && i_bready);
      if (changed) begin
        stale_r <= 1'b1;
      end else if (outstanding_r == '0) begin
        stale_r <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // A queued request of a client port is inside its partition and never in
  // the maintenance region.
  for (genvar pc = 0; pc < NUM_PC; pc++) begin : g_check
    a_fw_pc :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || stale_r || changed)
      i_req_valid[pc] |-> i_partition.pc_mask[pc]);
    a_fw_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || stale_r || changed)
      i_req_valid[pc] |-> req_inside(
        i_req[pc]
    ));
    a_fw_maint :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_valid[pc] |-> !req_maint(
        i_req[pc]
    ));
  end

endmodule

bind cou_axi_port cou_axi_port_sva u_fw_sva (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_partition(i_partition),
    .i_arvalid  (i_arvalid),
    .i_arready  (o_arready),
    .i_rvalid   (o_rvalid),
    .i_rready   (i_rready),
    .i_rlast    (o_rlast),
    .i_awvalid  (i_awvalid),
    .i_awready  (o_awready),
    .i_bvalid   (o_bvalid),
    .i_bready   (i_bready),
    .i_req_valid(o_req_valid),
    .i_req      (o_req)
);
