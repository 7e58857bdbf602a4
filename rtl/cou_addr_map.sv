// =============================================================================
// cou_addr_map.sv : burst decode, classification and firewall
// =============================================================================

module cou_addr_map
  import cou_pkg::*;
(
    // Burst as presented on AR or AW
    input axi_addr_t                   i_addr,
    input logic       [           7:0] i_len,
    input logic       [           2:0] i_size,
    input logic       [           1:0] i_burst,
    input logic       [AXI_USER_W-1:0] i_user,
    input partition_t                  i_partition,

    // Decode
    output logic       o_pc,
    output logic       o_row,
    output logic       o_error,
    output logic [6:0] o_pieces
);

  localparam int PAGE_W = 12;
  localparam int BLOCK_W = 6;
  localparam int END_W = 15;
  localparam int MAX_SIZE = 6;
  localparam int MEMBER_BIT = 6;

  // ===========================================================================
  // Burst extent
  // ===========================================================================
  logic [ PAGE_W-1:0] size_mask;
  logic [ PAGE_W-1:0] start_aligned;
  logic [  END_W-1:0] incr_end;
  logic               incr_cross;
  logic [BLOCK_W-1:0] unused_incr_offset;
  logic [        6:0] incr_pieces;

  logic               wrap_len_ok;
  logic [        3:0] wrap_log_len;
  logic [        4:0] wrap_log_window;
  logic [        6:0] wrap_pieces;

  logic               size_error;
  logic               burst_error;
  logic               fixed_error;
  logic               wrap_error;
  logic               illegal;

  assign size_mask          = PAGE_W'((13'd1 << i_size) - 13'd1);
  assign start_aligned      = i_addr[PAGE_W-1:0] & ~size_mask;

  // INCR: last beat address within the page, and the blocks it spans
  assign incr_end           = END_W'(start_aligned) + (END_W'(i_len) << i_size);
  assign incr_cross         = (incr_end[END_W-1:PAGE_W] != '0);
  assign unused_incr_offset = incr_end[BLOCK_W-1:0];
  assign incr_pieces        = 7'(incr_end[PAGE_W-1:BLOCK_W]) - 7'(i_addr[PAGE_W-1:BLOCK_W]) + 7'd1;

  // WRAP: window of (len + 1) << size bytes
  always_comb begin
    wrap_len_ok  = 1'b1;
    wrap_log_len = 4'd1;
    case (i_len)
      8'd1:    wrap_log_len = 4'd1;
      8'd3:    wrap_log_len = 4'd2;
      8'd7:    wrap_log_len = 4'd3;
      8'd15:   wrap_log_len = 4'd4;
      default: wrap_len_ok = 1'b0;
    endcase
  end

  assign wrap_log_window = 5'(i_size) + 5'(wrap_log_len);

  // A window larger than a block visits the start block twice when the start
  // is not block aligned, once at the beginning and once after the wrap.
  always_comb begin
    if (wrap_log_window <= 5'(BLOCK_W)) begin
      wrap_pieces = 7'd1;
    end else begin
      wrap_pieces = (7'd1 << (wrap_log_window - 5'(BLOCK_W))) + 7'(i_addr[BLOCK_W-1:0] != '0);
    end
  end

  // ===========================================================================
  // Illegal bursts
  // ===========================================================================
  assign size_error = (i_size > 3'(MAX_SIZE));
  assign burst_error = (i_burst == 2'b11);
  assign fixed_error = (i_burst == BURST_FIXED) && (i_len > 8'd15);

  assign wrap_error = (i_burst == BURST_WRAP)
                   && (!wrap_len_ok || ((i_addr[PAGE_W-1:0] & size_mask) != '0));

  assign illegal = size_error || burst_error || fixed_error || wrap_error
                || ((i_burst == BURST_INCR) && incr_cross);

  always_comb begin
    case (i_burst)
      BURST_INCR: o_pieces = incr_pieces;
      BURST_WRAP: o_pieces = wrap_pieces;
      default:    o_pieces = 7'd1;
    endcase
  end

  // ===========================================================================
  // Classification
  // ===========================================================================
  assign o_pc = addr_pc(i_addr);

  assign o_row = i_user[0]
              && (i_addr[PAGE_W-1:0] == '0)
              && (i_len == 8'(ROW_BEATS - 1))
              && (i_size == 3'(MAX_SIZE))
              && (i_burst == BURST_INCR);

  // ===========================================================================
  // Firewall
  // ===========================================================================
  // A burst of two or more pieces alternates over both banks of its VBA, so
  // only a single-piece burst can stay on one of them.
  bank_t bank_a;
  bank_t bank_b;
  logic  use_a;
  logic  use_b;
  logic  a_in_range;
  logic  b_in_range;
  logic  maint;
  logic  in_partition;

  assign bank_a = vba_bank_a(addr_vba(i_addr));
  assign bank_b = bank_a + BANK_W'(4);
  assign use_a = o_row || (o_pieces != 7'd1) || !i_addr[MEMBER_BIT];
  assign use_b = o_row || (o_pieces != 7'd1) || i_addr[MEMBER_BIT];
  assign a_in_range = (bank_a >= i_partition.bank_lo) && (bank_a <= i_partition.bank_hi);
  assign b_in_range = (bank_b >= i_partition.bank_lo) && (bank_b <= i_partition.bank_hi);
  assign maint = addr_is_maint(i_addr);

  assign in_partition = i_partition.pc_mask[o_pc] && (!use_a || a_in_range)
                     && (!use_b || b_in_range) && !maint;

  assign o_error = illegal || !in_partition;

endmodule
