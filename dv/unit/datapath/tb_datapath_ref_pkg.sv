// =============================================================================
// tb_datapath_ref_pkg.sv : reference SECDED model for the datapath testbench
// =============================================================================

package tb_datapath_ref_pkg;
  import cou_pkg::*;

  localparam int REF_DATA_W = 64;
  localparam int REF_CHECK_W = 8;
  localparam int REF_CODE_W = REF_DATA_W + REF_CHECK_W;

  typedef logic [REF_CHECK_W-1:0] ref_check_t;

  typedef struct {
    logic [REF_DATA_W-1:0] data;
    ref_check_t            syndrome;
    bit                    corrected;
    bit                    uncorrectable;
  } ref_result_t;

  // Static methods keep the model out of line in the simulator
  class secded_ref;
    static ref_check_t col[REF_CODE_W];

    // =========================================================================
    // Matrix
    // =========================================================================
    // Weight-3 columns come from bit triples (hi > mid > lo) in lexical order.
    // The weight-5 columns are the complements of the eight largest weight-3
    // columns taken from the largest down, which keeps them increasing.
    static function void build();
      int n;
      n = 0;
      for (int hi = 2; hi < REF_CHECK_W; hi++) begin
        for (int mid = 1; mid < hi; mid++) begin
          for (int lo = 0; lo < mid; lo++) begin
            col[n] = ref_check_t'((1 << hi) | (1 << mid) | (1 << lo));
            n++;
          end
        end
      end
      for (int k = 55; k >= 48; k--) begin
        col[n] = ~col[k];
        n++;
      end
      for (int j = 0; j < REF_CHECK_W; j++) begin
        col[REF_DATA_W+j] = ref_check_t'(1 << j);
      end
    endfunction

    // Spot values typed from the code definition
    static function int spot_errors();
      int errors;
      errors = 0;
      if (col[0] != 8'h07) errors++;
      if (col[1] != 8'h0B) errors++;
      if (col[2] != 8'h0D) errors++;
      if (col[3] != 8'h0E) errors++;
      if (col[4] != 8'h13) errors++;
      if (col[55] != 8'hE0) errors++;
      if (col[56] != 8'h1F) errors++;
      if (col[57] != 8'h2F) errors++;
      if (col[58] != 8'h37) errors++;
      if (col[59] != 8'h3B) errors++;
      if (col[60] != 8'h3D) errors++;
      if (col[61] != 8'h3E) errors++;
      if (col[62] != 8'h4F) errors++;
      if (col[63] != 8'h57) errors++;
      if (col[64] != 8'h01) errors++;
      if (col[71] != 8'h80) errors++;
      return errors;
    endfunction

    // =========================================================================
    // Encode and decode
    // =========================================================================
    static function ref_check_t encode(logic [REF_DATA_W-1:0] data);
      ref_check_t check;
      check = '0;
      for (int i = 0; i < REF_DATA_W; i++) begin
        if (data[i]) begin
          check = check ^ col[i];
        end
      end
      return check;
    endfunction

    static function ref_result_t decode(logic [REF_DATA_W-1:0] data, ref_check_t check);
      ref_result_t result;
      result.data          = data;
      result.syndrome      = check ^ encode(data);
      result.corrected     = 1'b0;
      result.uncorrectable = 1'b0;
      if (result.syndrome != '0) begin
        result.uncorrectable = 1'b1;
        for (int i = 0; i < REF_CODE_W; i++) begin
          if (col[i] == result.syndrome) begin
            result.uncorrectable = 1'b0;
            result.corrected     = 1'b1;
            if (i < REF_DATA_W) begin
              result.data[i] = ~result.data[i];
            end
          end
        end
      end
      return result;
    endfunction

    static function phy_data_t encode_burst(axi_data_t data);
      phy_data_t burst;
      for (int w = 0; w < NUM_WORDS; w++) begin
        burst[REF_CODE_W*w+:REF_DATA_W]             = data[REF_DATA_W*w+:REF_DATA_W];
        burst[REF_CODE_W*w+REF_DATA_W+:REF_CHECK_W] = encode(data[REF_DATA_W*w+:REF_DATA_W]);
      end
      return burst;
    endfunction

    static function axi_data_t random_data();
      axi_data_t value;
      for (int k = 0; k < AXI_DATA_W / 32; k++) begin
        value[32*k+:32] = $urandom;
      end
      return value;
    endfunction

  endclass

endpackage
