// =============================================================================
// fv_firewall.sv : partition and maintenance firewall at one client port
// =============================================================================

module fv_firewall
  import cou_pkg::*;
(
  input logic i_clk,

  // Partition, held by assumption
  input partition_t i_partition,

  // AXI master and back end, free each cycle
  input logic                       i_awvalid,
  input axi_id_t                    i_awid,
  input axi_addr_t                  i_awaddr,
  input logic      [           7:0] i_awlen,
  input logic      [           2:0] i_awsize,
  input logic      [           1:0] i_awburst,
  input logic      [AXI_USER_W-1:0] i_awuser,
  input logic                       i_wvalid,
  input axi_data_t                  i_wdata,
  input axi_strb_t                  i_wstrb,
  input logic                       i_wlast,
  input logic                       i_bready,
  input logic                       i_arvalid,
  input axi_id_t                    i_arid,
  input axi_addr_t                  i_araddr,
  input logic      [           7:0] i_arlen,
  input logic      [           2:0] i_arsize,
  input logic      [           1:0] i_arburst,
  input logic      [AXI_USER_W-1:0] i_aruser,
  input logic                       i_rready,
  input logic      [    NUM_PC-1:0] i_req_grant,
  input logic      [    NUM_PC-1:0] i_wb_ready,
  input logic      [    NUM_PC-1:0] i_wb_free_valid,
  input wb_slot_t  [    NUM_PC-1:0] i_wb_free_slot,
  input logic      [    NUM_PC-1:0] i_rb_valid,
  input rb_slot_t  [    NUM_PC-1:0] i_rb_slot,
  input axi_data_t [    NUM_PC-1:0] i_rb_data,
  input logic      [    NUM_PC-1:0] i_rb_err
);

  // ===========================================================================
  // Reset in the first cycle only
  // ===========================================================================
  logic rst_n;
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  assign rst_n = started_r;

  // Partition constant
  partition_t partition;
  partition_t partition_r;

  always_ff @(posedge i_clk) begin
    partition_r <= i_partition;
  end

  assign partition = i_partition;

  always_comb begin
    if (started_r) begin
      assume (i_partition == partition_r);
    end
  end

  // ===========================================================================
  // Design under test
  // ===========================================================================
  logic                   awready;
  logic                   wready;
  logic                   bvalid;
  axi_id_t                bid;
  logic      [       1:0] bresp;
  logic                   arready;
  logic                   rvalid;
  axi_id_t                rid;
  axi_data_t              rdata;
  logic      [       1:0] rresp;
  logic                   rlast;
  logic      [NUM_PC-1:0] req_valid;
  logic      [NUM_PC-1:0] rsv_ok;
  logic      [NUM_PC-1:0] promote;
  logic      [NUM_PC-1:0] parked;
  req_t      [NUM_PC-1:0] req;
  logic      [NUM_PC-1:0] wb_valid;
  wb_slot_t  [NUM_PC-1:0] wb_slot;
  axi_data_t [NUM_PC-1:0] wb_data;
  axi_strb_t [NUM_PC-1:0] wb_strb;
  logic                   stat_rd_first;
  logic      [ LAT_W-1:0] stat_rd_lat;

  cou_axi_port #(
      .PORT(0)
  ) u_port (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .i_awvalid      (i_awvalid),
      .o_awready      (awready),
      .i_awid         (i_awid),
      .i_awaddr       (i_awaddr),
      .i_awlen        (i_awlen),
      .i_awsize       (i_awsize),
      .i_awburst      (i_awburst),
      .i_awuser       (i_awuser),
      .i_wvalid       (i_wvalid),
      .o_wready       (wready),
      .i_wdata        (i_wdata),
      .i_wstrb        (i_wstrb),
      .i_wlast        (i_wlast),
      .o_bvalid       (bvalid),
      .i_bready       (i_bready),
      .o_bid          (bid),
      .o_bresp        (bresp),
      .i_arvalid      (i_arvalid),
      .o_arready      (arready),
      .i_arid         (i_arid),
      .i_araddr       (i_araddr),
      .i_arlen        (i_arlen),
      .i_arsize       (i_arsize),
      .i_arburst      (i_arburst),
      .i_aruser       (i_aruser),
      .o_rvalid       (rvalid),
      .i_rready       (i_rready),
      .o_rid          (rid),
      .o_rdata        (rdata),
      .o_rresp        (rresp),
      .o_rlast        (rlast),
      .i_partition    (partition),
      .o_req_valid    (req_valid),
      .o_req          (req),
      .i_req_grant    (i_req_grant),
      .i_rd_start_valid('0),
      .i_rd_start_port('0),
      .i_rd_start_burst('0),
      .o_rsv_ok       (rsv_ok),
      .o_promote      (promote),
      .i_parked       ('0),
      .o_parked       (parked),
      .o_wb_valid     (wb_valid),
      .o_wb_slot      (wb_slot),
      .o_wb_data      (wb_data),
      .o_wb_strb      (wb_strb),
      .i_wb_ready     (i_wb_ready),
      .i_wb_free_valid(i_wb_free_valid),
      .i_wb_free_slot (i_wb_free_slot),
      .i_rb_valid     (i_rb_valid),
      .i_rb_slot      (i_rb_slot),
      .i_rb_data      (i_rb_data),
      .i_rb_err       (i_rb_err),
      .o_stat_rd_first(stat_rd_first),
      .o_stat_rd_lat  (stat_rd_lat)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================
  // AXI address held while it waits
  logic                       ar_wait_r;
  logic                       aw_wait_r;
  axi_id_t                    ar_id_r;
  axi_addr_t                  ar_addr_r;
  logic      [           7:0] ar_len_r;
  logic      [           2:0] ar_size_r;
  logic      [           1:0] ar_burst_r;
  logic      [AXI_USER_W-1:0] ar_user_r;
  axi_id_t                    aw_id_r;
  axi_addr_t                  aw_addr_r;
  logic      [           7:0] aw_len_r;
  logic      [           2:0] aw_size_r;
  logic      [           1:0] aw_burst_r;
  logic      [AXI_USER_W-1:0] aw_user_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      ar_wait_r <= 1'b0;
      aw_wait_r <= 1'b0;
    end else begin
      ar_wait_r <= i_arvalid && !arready;
      aw_wait_r <= i_awvalid && !awready;
    end
    ar_id_r    <= i_arid;
    ar_addr_r  <= i_araddr;
    ar_len_r   <= i_arlen;
    ar_size_r  <= i_arsize;
    ar_burst_r <= i_arburst;
    ar_user_r  <= i_aruser;
    aw_id_r    <= i_awid;
    aw_addr_r  <= i_awaddr;
    aw_len_r   <= i_awlen;
    aw_size_r  <= i_awsize;
    aw_burst_r <= i_awburst;
    aw_user_r  <= i_awuser;
  end

  always_comb begin
    if (ar_wait_r) begin
      assume (i_arvalid);
      assume ({i_arid, i_araddr, i_arlen, i_arsize, i_arburst, i_aruser}
              == {ar_id_r, ar_addr_r, ar_len_r, ar_size_r, ar_burst_r, ar_user_r});
    end
    if (aw_wait_r) begin
      assume (i_awvalid);
      assume ({i_awid, i_awaddr, i_awlen, i_awsize, i_awburst, i_awuser}
              == {aw_id_r, aw_addr_r, aw_len_r, aw_size_r, aw_burst_r, aw_user_r});
    end
  end

  // Grants only for a valid head, and read data once for each read piece
  // that has left the queue
  logic [NUM_PC-1:0][RB_SLOTS-1:0] rb_owed_r;

  always_comb begin
    for (int pc = 0; pc < NUM_PC; pc++) begin
      assume (!i_req_grant[pc] || req_valid[pc]);
      assume (!i_rb_valid[pc] || rb_owed_r[pc][i_rb_slot[pc]]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      rb_owed_r <= '0;
    end else begin
      for (int pc = 0; pc < NUM_PC; pc++) begin
        if (i_rb_valid[pc]) begin
          rb_owed_r[pc][i_rb_slot[pc]] <= 1'b0;
        end
        if (i_req_grant[pc] && !req[pc].write) begin
          rb_owed_r[pc][rb_slot_t'(req[pc].slot)] <= 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  function automatic logic bank_inside(bank_t bank);
    return (bank >= partition.bank_lo) && (bank <= partition.bank_hi);
  endfunction

  always @(posedge i_clk) begin
    if (rst_n) begin
      for (int pc = 0; pc < NUM_PC; pc++) begin
        if (req_valid[pc]) begin
          // Pseudo-channel in the mask
          assert (partition.pc_mask[pc]);

          // Bank in range, both banks of the VBA for a row request
          if (req[pc].row) begin
            assert (bank_inside(vba_bank_a(bank_vba(req[pc].bank))));
            assert (bank_inside(vba_bank_a(bank_vba(req[pc].bank)) + bank_t'(4)));
          end else begin
            assert (bank_inside(req[pc].bank));
          end

          // Never the maintenance region
          assert (!((req[pc].row_addr == '1) && (bank_vba(req[pc].bank) == vba_t'(NUM_VBAS - 1))));
        end
      end
    end
  end

endmodule
