// =============================================================================
// fv_addr_map.sv : firewall decision against every beat of a burst
// =============================================================================

module fv_addr_map
  import cou_pkg::*;
(
  input logic i_clk,

  // One burst and one of its beats, free
  input axi_addr_t                   i_addr,
  input logic       [           7:0] i_len,
  input logic       [           2:0] i_size,
  input logic       [           1:0] i_burst,
  input logic       [AXI_USER_W-1:0] i_user,
  input partition_t                  i_partition,
  input logic       [           7:0] i_beat
);

  localparam int PAGE_W = 12;
  localparam int WIDE_W = AXI_ADDR_W + 12;

  typedef logic [WIDE_W-1:0] wide_t;

  // ===========================================================================
  // Design under test
  // ===========================================================================
  logic       pc;
  logic       row;
  logic       error;
  logic [6:0] pieces;

  cou_addr_map u_map (
      .i_addr     (i_addr),
      .i_len      (i_len),
      .i_size     (i_size),
      .i_burst    (i_burst),
      .i_user     (i_user),
      .i_partition(i_partition),
      .o_pc       (pc),
      .o_row      (row),
      .o_error    (error),
      .o_pieces   (pieces)
  );

  // ===========================================================================
  // Reference beat address, as AXI4 defines it
  // ===========================================================================
  wide_t     bytes;
  wide_t     aligned;
  wide_t     window;
  wide_t     boundary;
  wide_t     beat_wide;
  axi_addr_t beat_addr;

  always_comb begin
    bytes    = wide_t'(1) << i_size;
    aligned  = (wide_t'(i_addr) >> i_size) << i_size;
    window   = bytes * (wide_t'(i_len) + wide_t'(1));
    boundary = wide_t'(i_addr) & ~(window - wide_t'(1));
    unique case (i_burst)
      BURST_FIXED: beat_wide = wide_t'(i_addr);
      BURST_WRAP:
      beat_wide = boundary
                             + ((wide_t'(i_addr) + wide_t'(i_beat) * bytes - boundary)
                                & (window - wide_t'(1)));
      default: beat_wide = (i_beat == '0) ? wide_t'(i_addr) : aligned + wide_t'(i_beat) * bytes;
    endcase
    beat_addr = axi_addr_t'(beat_wide);
  end

  function automatic logic bank_inside(bank_t bank);
    return (bank >= i_partition.bank_lo) && (bank <= i_partition.bank_hi);
  endfunction

  // ===========================================================================
  // Properties
  // ===========================================================================
  always_comb begin
    assume (i_beat <= i_len);
  end

  always @(posedge i_clk) begin
    if (!error) begin
      // The beat stays in the burst's 4 KB block and inside the address space
      assert (beat_wide[WIDE_W-1:PAGE_W] == wide_t'(i_addr[AXI_ADDR_W-1:PAGE_W]));

      // Pseudo-channel, bank and maintenance region of the beat
      assert (i_partition.pc_mask[addr_pc(beat_addr)]);
      assert (pc == addr_pc(beat_addr));
      assert (bank_inside(addr_bank(beat_addr)));
      assert (!addr_is_maint(beat_addr));

      // A row burst needs both banks of its VBA
      if (row) begin
        assert (bank_inside(vba_bank_a(addr_vba(i_addr))));
        assert (bank_inside(vba_bank_a(addr_vba(i_addr)) + bank_t'(4)));
      end
    end
  end

endmodule
