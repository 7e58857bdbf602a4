// =============================================================================
// cou_secded_enc.sv : SECDED check byte of one 64-bit word
// =============================================================================

module cou_secded_enc
  import cou_pkg::*;
  import cou_secded_pkg::*;
(
    input  logic [ WORD_W-1:0] i_data,
    output logic [CHECK_W-1:0] o_check
);

  always_comb begin
    for (int j = 0; j < CHECK_W; j++) begin
      o_check[j] = ^(i_data & CHECK_MASKS[j]);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  if (!columns_valid()) begin : g_bad_columns
    $error("cou_secded_enc: H-matrix columns are not distinct and nonzero");
  end

endmodule
