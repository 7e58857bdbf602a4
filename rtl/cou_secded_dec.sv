// =============================================================================
// cou_secded_dec.sv : two-stage SECDED check and correction of one word
// =============================================================================

module cou_secded_dec
  import cou_pkg::*;
  import cou_secded_pkg::*;
(
    input logic i_clk,

    // Word as read
    input logic [ WORD_W-1:0] i_data,
    input logic [CHECK_W-1:0] i_check,
    input logic               i_correct,

    // Two cycles later
    output logic [ WORD_W-1:0] o_data,
    output logic [CHECK_W-1:0] o_check,
    output logic [CHECK_W-1:0] o_syndrome,
    output logic               o_corrected,
    output logic               o_uncorrectable
);

  // ===========================================================================
  // Stage 1: syndrome
  // ===========================================================================
  logic [CHECK_W-1:0] recomputed;
  logic [ WORD_W-1:0] data_r;
  logic [CHECK_W-1:0] check_r;
  logic [CHECK_W-1:0] syndrome_r;
  logic               correct_r;

  cou_secded_enc u_enc (
      .i_data (i_data),
      .o_check(recomputed)
  );

  always_ff @(posedge i_clk) begin
    data_r     <= i_data;
    check_r    <= i_check;
    syndrome_r <= i_check ^ recomputed;
    correct_r  <= i_correct;
  end

  // ===========================================================================
  // Stage 2: locate and correct
  // ===========================================================================
  logic [CODE_W-1:0] match;
  logic              single;
  logic              nonzero;
  logic [WORD_W-1:0] data_nxt;
  logic              corrected_nxt;
  logic              uncorrectable_nxt;

  always_comb begin
    for (int i = 0; i < CODE_W; i++) begin
      match[i] = (syndrome_r == COLUMNS[i]);
    end
    single            = |match;
    nonzero           = |syndrome_r;
    data_nxt          = correct_r ? (data_r ^ match[WORD_W-1:0]) : data_r;
    corrected_nxt     = correct_r && single;
    uncorrectable_nxt = correct_r && nonzero && !single;
  end

  always_ff @(posedge i_clk) begin
    o_data          <= data_nxt;
    o_check         <= check_r;
    o_syndrome      <= syndrome_r;
    o_corrected     <= corrected_nxt;
    o_uncorrectable <= uncorrectable_nxt;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_match_onehot :
  assert property (@(posedge i_clk) $onehot0(match));
`endif

endmodule
