// =============================================================================
// tb_maint_eye_pkg.sv : patterns and eye rules of the maintenance testbench
// =============================================================================

package tb_maint_eye_pkg;

  localparam int LANES = 9;
  localparam int BITS = 72;
  localparam int WORDS = 8;
  localparam int TAPS = 64;

  // Read-pattern mode byte of lane l at beat w, from the LFSR definition
  function automatic bit [7:0] pattern_byte(bit [12:0] seed, int lane, int beat);
    /*verilator no_inline_task*/
    bit [15:0] s;
    s = {seed, 3'b001} ^ {4'(lane), 12'h000};
    for (int i = 0; i < 8 * beat; i++) begin
      s = {s[14:0], s[15] ^ s[13] ^ s[12] ^ s[10]};
    end
    return s[7:0];
  endfunction

  function automatic bit [575:0] pattern_burst(bit [12:0] seed);
    /*verilator no_inline_task*/
    bit [575:0] b;
    for (int w = 0; w < WORDS; w++) begin
      for (int l = 0; l < LANES; l++) begin
        b[72*w+8*l+:8] = pattern_byte(seed, l, w);
      end
    end
    return b;
  endfunction

  // Hsiao column of data bit i: weight-3 values, then the first weight-5 ones
  function automatic bit [7:0] hsiao_column(int i);
    /*verilator no_inline_task*/
    int n;
    n = 0;
    for (int v = 0; v < 256; v++) begin
      if ($countones(8'(v)) == 3) begin
        if (n == i) return 8'(v);
        n++;
      end
    end
    for (int v = 0; v < 256; v++) begin
      if ($countones(8'(v)) == 5) begin
        if (n == i) return 8'(v);
        n++;
      end
    end
    return 8'h00;
  endfunction

  function automatic bit [7:0] check_byte(bit [63:0] word);
    /*verilator no_inline_task*/
    bit [7:0] c;
    c = '0;
    for (int i = 0; i < 64; i++) begin
      if (word[i]) c ^= hsiao_column(i);
    end
    return c;
  endfunction

  // Stored burst of a 512-bit write
  function automatic bit [575:0] encode(bit [511:0] data);
    /*verilator no_inline_task*/
    bit [575:0] b;
    for (int w = 0; w < WORDS; w++) begin
      b[72*w+:64]   = data[64*w+:64];
      b[72*w+64+:8] = check_byte(data[64*w+:64]);
    end
    return b;
  endfunction

  function automatic int iabs(int x);
    /*verilator no_inline_task*/
    return (x < 0) ? -x : x;
  endfunction

endpackage
