// =============================================================================
// cou_secded_pkg.sv : Hsiao (72,64) SECDED matrix constants
// =============================================================================

package cou_secded_pkg;
  import cou_pkg::*;

  localparam int CODE_W = WORD_W + CHECK_W;
  localparam int WEIGHT_LOW = 3;
  localparam int WEIGHT_HIGH = 5;

  // Poisoned check byte of a merged word that read back uncorrectable
  localparam logic [CHECK_W-1:0] POISON_FLIP = 8'h03;

  typedef logic [CHECK_W-1:0] check_t;
  typedef check_t [CODE_W-1:0] columns_t;
  typedef logic [CHECK_W-1:0][WORD_W-1:0] check_masks_t;

  // ===========================================================================
  // H-matrix columns
  // ===========================================================================
  // Data bits take the weight-3 values in increasing order, then the first
  // weight-5 values. Check bit j is the unit column (1 << j).
  function automatic columns_t build_columns();
    columns_t columns;
    int       next;
    columns = '0;
    next    = 0;
    for (int value = 0; value < (1 << CHECK_W); value++) begin
      if ($countones(check_t'(value)) == WEIGHT_LOW && next < WORD_W) begin
        columns[next] = check_t'(value);
        next++;
      end
    end
    for (int value = 0; value < (1 << CHECK_W); value++) begin
      if ($countones(check_t'(value)) == WEIGHT_HIGH && next < WORD_W) begin
        columns[next] = check_t'(value);
        next++;
      end
    end
    for (int j = 0; j < CHECK_W; j++) begin
      columns[WORD_W+j] = check_t'(1 << j);
    end
    return columns;
  endfunction

  localparam columns_t COLUMNS = build_columns();

  // Data bits covered by each check bit
  function automatic check_masks_t build_check_masks();
    check_masks_t masks;
    for (int j = 0; j < CHECK_W; j++) begin
      for (int i = 0; i < WORD_W; i++) begin
        masks[j][i] = COLUMNS[i][j];
      end
    end
    return masks;
  endfunction

  localparam check_masks_t CHECK_MASKS = build_check_masks();

  // Every column nonzero and distinct
  function automatic bit columns_valid();
    bit valid;
    valid = 1'b1;
    for (int i = 0; i < CODE_W; i++) begin
      if (COLUMNS[i] == '0) begin
        valid = 1'b0;
      end
      for (int k = i + 1; k < CODE_W; k++) begin
        if (COLUMNS[i] == COLUMNS[k]) begin
          valid = 1'b0;
        end
      end
    end
    return valid;
  endfunction

endpackage
