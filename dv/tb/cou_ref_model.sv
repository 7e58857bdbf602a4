// =============================================================================
// cou_ref_model.sv : transaction-level reference model of the channel
// =============================================================================

typedef class cou_ref_model;

// =============================================================================
// One 64-byte piece of a burst
// =============================================================================
class cou_ref_piece;
  int unsigned block;
  int          first_beat;
  int          num_beats;
  bit [63:0]   strb;
  bit [511:0]  data;
endclass

// =============================================================================
// A decoded burst
// =============================================================================
class cou_ref_burst;
  bit           illegal;
  bit           row;
  bit           outside;
  bit           maint;
  bit           pc;
  bit [29:0]    beat_addr[$];
  int           beat_piece[$];
  cou_ref_piece pieces[$];

  function bit slverr();
    return illegal || outside;
  endfunction
endclass

// =============================================================================
// Contents of one block: data, unknown bytes and stored bit errors
// =============================================================================
class cou_ref_value;
  bit [511:0] data;
  bit [63:0]  unknown;
  bit [575:0] error;

  function cou_ref_value copy();
    cou_ref_value v = new();
    v.data    = data;
    v.unknown = unknown;
    v.error   = error;
    return v;
  endfunction

  function string key();
    return $sformatf("%h_%h_%h", data, unknown, error);
  endfunction

  // Burst as the device holds it, with its check bytes
  function bit [575:0] stored(cou_ref_model model);
    bit [575:0] burst;
    for (int w = 0; w < 8; w++) begin
      burst[72*w +: 64]    = data[64*w +: 64];
      burst[72*w + 64 +: 8] = model.check_byte(data[64*w +: 64]);
    end
    return burst ^ error;
  endfunction
endclass

// =============================================================================
// Expected read of one block
// =============================================================================
class cou_ref_read;
  bit [511:0] data;
  bit [63:0]  checked;
  bit         slverr;
  bit         any_resp;
endclass

// =============================================================================
// Register map entry
// =============================================================================
typedef enum int {
  REG_RO,
  REG_RW,
  REG_W1C,
  REG_WO,
  REG_CLEAR,
  REG_LOG
} cou_reg_kind_e;

class cou_ref_reg;
  string         name;
  bit [11:0]     addr;
  bit [31:0]     reset;
  bit [31:0]     mask;
  cou_reg_kind_e kind;

  function new(string name, bit [11:0] addr, bit [31:0] reset, bit [31:0] mask,
               cou_reg_kind_e kind);
    this.name  = name;
    this.addr  = addr;
    this.reset = reset;
    this.mask  = mask;
    this.kind  = kind;
  endfunction
endclass

// =============================================================================
// Reference model
// =============================================================================
class cou_ref_model;

  // Register addresses
  localparam bit [11:0] REG_ID             = 12'h000;
  localparam bit [11:0] REG_CTRL           = 12'h004;
  localparam bit [11:0] REG_STATUS         = 12'h008;
  localparam bit [11:0] REG_IRQ_STATUS     = 12'h00C;
  localparam bit [11:0] REG_IRQ_ENABLE     = 12'h010;
  localparam bit [11:0] REG_PHY_CTL        = 12'h014;
  localparam bit [11:0] REG_TIMING         = 12'h040;
  localparam bit [11:0] REG_QOS_WEIGHT     = 12'h100;
  localparam bit [11:0] REG_QOS_QUANTUM    = 12'h114;
  localparam bit [11:0] REG_QOS_DEFICIT    = 12'h118;
  localparam bit [11:0] REG_QOS_AGE_CAP    = 12'h11C;
  localparam bit [11:0] REG_QOS_RESERVE    = 12'h120;
  localparam bit [11:0] REG_PARTITION      = 12'h140;
  localparam bit [11:0] REG_WR_WATERMARK   = 12'h160;
  localparam bit [11:0] REG_WR_AGE_CAP     = 12'h164;
  localparam bit [11:0] REG_HIT_CAP        = 12'h168;
  localparam bit [11:0] REG_ROW_AGE        = 12'h16C;
  localparam bit [11:0] REG_REF_CTRL       = 12'h170;
  localparam bit [11:0] REG_DRIFT_PERIOD   = 12'h180;
  localparam bit [11:0] REG_DRIFT_BUDGET   = 12'h184;
  localparam bit [11:0] REG_ECC_LOG_ADDR   = 12'h1C0;
  localparam bit [11:0] REG_ECC_LOG_INFO   = 12'h1C4;
  localparam bit [11:0] REG_ECC_CORR       = 12'h1C8;
  localparam bit [11:0] REG_ECC_UNCORR     = 12'h1CC;
  localparam bit [11:0] REG_PORT_COUNTERS  = 12'h200;

  localparam int        NUM_PORTS          = 4;
  localparam bit [7:0]  POISON_PATTERN     = 8'h03;

  // Memory and configuration
  cou_ref_value mem[int unsigned];
  bit [1:0]     pc_mask[NUM_PORTS];
  bit [3:0]     bank_lo[NUM_PORTS];
  bit [3:0]     bank_hi[NUM_PORTS];
  bit           ecc_en;

  // Register map
  cou_ref_reg   regs[$];
  cou_ref_reg   reg_by_addr[int unsigned];

  // SECDED columns
  bit [7:0]     hsiao_col[64];

  function new();
    build_hsiao();
    build_regs();
    config_reset();
  endfunction

  // ===========================================================================
  // Address map
  // ===========================================================================
  static function bit addr_pc(bit [29:0] addr);
    return addr[12];
  endfunction

  static function bit [2:0] addr_vba(bit [29:0] addr);
    return addr[15:13];
  endfunction

  static function bit [3:0] addr_bank(bit [29:0] addr);
    return {addr[15], addr[6], addr[14:13]};
  endfunction

  static function bit [13:0] addr_row(bit [29:0] addr);
    return addr[29:16];
  endfunction

  static function bit [4:0] addr_col(bit [29:0] addr);
    return addr[11:7];
  endfunction

  static function bit [3:0] vba_bank_a(bit [2:0] vba);
    return {vba[2], 1'b0, vba[1:0]};
  endfunction

  static function bit addr_is_maint(bit [29:0] addr);
    return (addr[29:16] == 14'h3FFF) && (addr[15:13] == 3'd7);
  endfunction

  // Address of a DRAM location, for tests that look at the device
  static function bit [29:0] dram_addr(bit pc, bit [3:0] bank, bit [13:0] row, bit [4:0] col);
    bit [29:0] addr;
    addr        = '0;
    addr[29:16] = row;
    addr[15]    = bank[3];
    addr[14:13] = bank[1:0];
    addr[12]    = pc;
    addr[11:7]  = col;
    addr[6]     = bank[2];
    return addr;
  endfunction

  // ===========================================================================
  // Configuration
  // ===========================================================================
  function void config_reset();
    for (int p = 0; p < NUM_PORTS; p++) begin
      pc_mask[p] = 2'b11;
      bank_lo[p] = 4'd0;
      bank_hi[p] = 4'd15;
    end
    ecc_en = 1'b1;
  endfunction

  // Mirror of a successful APB write
  function void apb_write(bit [11:0] addr, bit [31:0] data);
    if (addr == REG_CTRL) begin
      ecc_en = data[0];
    end
    if (addr >= REG_PARTITION && addr < REG_PARTITION + 4 * NUM_PORTS && addr[1:0] == 2'b00) begin
      int p = (addr - REG_PARTITION) >> 2;
      pc_mask[p] = data[1:0];
      bank_lo[p] = data[11:8];
      bank_hi[p] = data[15:12];
    end
  endfunction

  static function bit [31:0] partition_word(bit [1:0] mask, bit [3:0] lo, bit [3:0] hi);
    return {16'h0, hi, lo, 6'h0, mask};
  endfunction

  function bit column_inside(int port, bit [29:0] addr);
    bit [3:0] bank = addr_bank(addr);
    if (addr_is_maint(addr)) return 1'b0;
    if (!pc_mask[port][addr_pc(addr)]) return 1'b0;
    return (bank >= bank_lo[port]) && (bank <= bank_hi[port]);
  endfunction

  function bit row_inside(int port, bit [29:0] addr);
    bit [3:0] bank_a = vba_bank_a(addr_vba(addr));
    bit [3:0] bank_b = bank_a + 4'd4;
    if (addr_is_maint(addr)) return 1'b0;
    if (!pc_mask[port][addr_pc(addr)]) return 1'b0;
    return (bank_a >= bank_lo[port]) && (bank_a <= bank_hi[port]) &&
           (bank_b >= bank_lo[port]) && (bank_b <= bank_hi[port]);
  endfunction

  // ===========================================================================
  // Burst decode
  // ===========================================================================
  static function bit is_row(bit [29:0] addr, int len, int size, bit [1:0] burst, bit user);
    return user && (addr[11:0] == 12'h000) && (len == 63) && (size == 6) && (burst == 2'b01);
  endfunction

  static function bit is_illegal(bit [29:0] addr, int len, int size, bit [1:0] burst);
    longint unsigned bytes;
    longint unsigned aligned;
    longint unsigned last;
    if (size > 6) return 1'b1;
    bytes = longint'(1) << size;
    aligned = addr & ~(bytes - 1);
    case (burst)
      2'b00: return len > 15;
      2'b10: begin
        if (!(len == 1 || len == 3 || len == 7 || len == 15)) return 1'b1;
        return aligned != addr;
      end
      2'b01: begin
        last = aligned + longint'(len) * bytes + bytes - 1;
        return (last >> 12) != (longint'(addr) >> 12);
      end
      default: return 1'b1;
    endcase
  endfunction

  static function bit [29:0] beat_address(bit [29:0] addr, int len, int size, bit [1:0] burst,
                                          int beat);
    longint unsigned bytes   = longint'(1) << size;
    longint unsigned aligned = addr & ~(bytes - 1);
    longint unsigned wrap;
    longint unsigned lower;
    case (burst)
      2'b00: return addr;
      2'b10: begin
        wrap  = bytes * (len + 1);
        lower = addr & ~(wrap - 1);
        return 30'(lower + ((addr - lower + beat * bytes) % wrap));
      end
      default: return (beat == 0) ? addr : 30'(aligned + beat * bytes);
    endcase
  endfunction

  // Split and check a burst; data and strobes are merged for writes
  function cou_ref_burst decode(int port, bit write, bit [29:0] addr, int len, int size,
                                bit [1:0] burst, bit user, ref bit [511:0] data[$],
                                ref bit [63:0] strb[$]);
    cou_ref_burst b = new();
    cou_ref_piece piece;
    b.illegal = is_illegal(addr, len, size, burst);
    b.row     = is_row(addr, len, size, burst, user);
    b.pc      = addr_pc(addr);
    if (b.illegal) return b;

    for (int i = 0; i <= len; i++) begin
      bit [29:0] beat = beat_address(addr, len, size, burst, i);
      int unsigned block = beat >> 6;
      b.beat_addr.push_back(beat);
      if (piece == null || piece.block != block) begin
        piece = new();
        piece.block      = block;
        piece.first_beat = i;
        piece.num_beats  = 0;
        piece.strb       = '0;
        piece.data       = '0;
        b.pieces.push_back(piece);
      end
      piece.num_beats++;
      b.beat_piece.push_back(b.pieces.size() - 1);
      if (addr_is_maint(beat)) b.maint = 1'b1;
      if (write && i < data.size()) begin
        bit [63:0] beat_strb = (i < strb.size()) ? strb[i] : '1;
        for (int k = 0; k < 64; k++) begin
          if (beat_strb[k]) begin
            piece.strb[k]        = 1'b1;
            piece.data[8*k +: 8] = data[i][8*k +: 8];
          end
        end
      end
    end

    if (b.row) begin
      b.outside = !row_inside(port, addr);
    end else begin
      foreach (b.pieces[j]) begin
        if (!column_inside(port, 30'(b.pieces[j].block) << 6)) b.outside = 1'b1;
      end
    end
    return b;
  endfunction

  // ===========================================================================
  // SECDED (72,64)
  // ===========================================================================
  function void build_hsiao();
    int n3 = 0;
    int n5 = 0;
    for (int v = 0; v < 256; v++) begin
      if ($countones(v) == 3 && n3 < 56) begin
        hsiao_col[n3] = 8'(v);
        n3++;
      end
    end
    for (int v = 0; v < 256; v++) begin
      if ($countones(v) == 5 && n5 < 8) begin
        hsiao_col[56 + n5] = 8'(v);
        n5++;
      end
    end
  endfunction

  function bit [7:0] check_byte(bit [63:0] word);
    bit [7:0] check = '0;
    for (int i = 0; i < 64; i++) begin
      if (word[i]) check ^= hsiao_col[i];
    end
    return check;
  endfunction

  // Syndrome of a 72-bit error pattern (data in [63:0], check in [71:64])
  function bit [7:0] syndrome(bit [71:0] error);
    return check_byte(error[63:0]) ^ error[71:64];
  endfunction

  // Error class of a syndrome: 0 good, 1 corrected, 2 uncorrectable
  function int classify(bit [7:0] syn);
    if (syn == 0) return 0;
    for (int j = 0; j < 8; j++) begin
      if (syn == (8'd1 << j)) return 1;
    end
    for (int i = 0; i < 64; i++) begin
      if (syn == hsiao_col[i]) return 1;
    end
    return 2;
  endfunction

  // Corrected data of a word whose bits were flipped by an error pattern
  function bit [63:0] correct(bit [63:0] seen, bit [7:0] syn);
    for (int i = 0; i < 64; i++) begin
      if (syn == hsiao_col[i]) return seen ^ (64'd1 << i);
    end
    return seen;
  endfunction

  // ===========================================================================
  // Memory
  // ===========================================================================
  function cou_ref_value block_value(int unsigned block);
    cou_ref_value v;
    if (mem.exists(block)) return mem[block].copy();
    v = new();
    v.data    = '0;
    v.unknown = '0;
    v.error   = '0;
    return v;
  endfunction

  function void set_block(int unsigned block, cou_ref_value v);
    mem[block] = v.copy();
  endfunction

  // Word as the data path sees it: data as read, error class after ECC
  function void read_word(int unsigned block, cou_ref_value v, int w, output bit [63:0] data,
                          output int err);
    bit [71:0] error = v.error[72*w +: 72];
    bit [7:0]  syn;
    syn  = syndrome(error);
    data = v.data[64*w +: 64] ^ error[63:0];
    if (!ecc_en) begin
      err = 0;
      return;
    end
    err = classify(syn);
    if (err == 1) data = correct(data, syn);
  endfunction

  // Apply one write piece to a block value
  function cou_ref_value apply_write(int unsigned block, cou_ref_value old, bit [63:0] strb,
                                     bit [511:0] data);
    cou_ref_value v = old.copy();
    for (int w = 0; w < 8; w++) begin
      bit [7:0] s = strb[8*w +: 8];
      if (s == 8'hFF) begin
        v.data[64*w +: 64]   = data[64*w +: 64];
        v.unknown[8*w +: 8]  = '0;
        v.error[72*w +: 72]  = '0;
      end else if (s != 8'h00) begin
        bit [63:0] merged;
        int        err;
        read_word(block, old, w, merged, err);
        for (int k = 0; k < 8; k++) begin
          if (s[k]) begin
            merged[8*k +: 8]    = data[64*w + 8*k +: 8];
            v.unknown[8*w + k]  = 1'b0;
          end
        end
        // A merge over an uncorrectable word is written poisoned
        v.data[64*w +: 64]  = merged;
        v.error[72*w +: 72] = (ecc_en && err == 2) ? {POISON_PATTERN, 64'h0} : 72'h0;
      end
    end
    return v;
  endfunction

  // Expected read of a block value
  function cou_ref_read expect_read(int unsigned block, cou_ref_value v);
    cou_ref_read r = new();
    r.slverr   = 1'b0;
    r.any_resp = (v.unknown != '0);
    r.checked  = ~v.unknown;
    for (int w = 0; w < 8; w++) begin
      bit [63:0] data;
      int        err;
      read_word(block, v, w, data, err);
      r.data[64*w +: 64] = data;
      if (err == 2) r.slverr = 1'b1;
    end
    return r;
  endfunction

  // Drop contents of a block whose writes were in flight across a core reset
  function void forget_block(int unsigned block);
    cou_ref_value v = new();
    v.data    = '0;
    v.unknown = '1;
    v.error   = '0;
    mem[block] = v;
  endfunction

  // ===========================================================================
  // Register map
  // ===========================================================================
  function void add_reg(string name, bit [11:0] addr, bit [31:0] reset, bit [31:0] mask,
                        cou_reg_kind_e kind);
    cou_ref_reg r = new(name, addr, reset, mask, kind);
    regs.push_back(r);
    reg_by_addr[addr] = r;
  endfunction

  function void build_regs();
    string timing_names[22] = '{
      "T_RRDS", "T_RRDL", "T_CCDS", "T_CCDL", "T_RC", "T_RCDRD", "T_RCDWR", "T_RAS",
      "T_RP", "T_RTP", "T_WR", "T_RFCPB", "T_RREFD", "T_FAW", "T_RTW", "T_WTR",
      "T_R2RS", "T_W2WS", "T_REFIPB", "RL", "WL", "RD_LAT"
    };
    int timing_reset[22] = '{
      3, 4, 2, 4, 48, 15, 11, 33, 15, 8, 16, 299, 9, 16, 8, 8, 69, 69, 4157, 14, 10, 16
    };

    add_reg("ID",               REG_ID,           32'h434F_0100, 32'h0000_0000, REG_RO);
    add_reg("CTRL",             REG_CTRL,         32'h0000_0003, 32'h0000_0003, REG_RW);
    add_reg("STATUS",           REG_STATUS,       32'h0000_0002, 32'h0000_0000, REG_RO);
    add_reg("IRQ_STATUS",       REG_IRQ_STATUS,   32'h0000_0000, 32'h0000_000F, REG_W1C);
    add_reg("IRQ_ENABLE",       REG_IRQ_ENABLE,   32'h0000_0000, 32'h0000_000F, REG_RW);
    add_reg("PHY_CTL",          REG_PHY_CTL,      32'h0000_0000, 32'h0000_0000, REG_WO);

    for (int k = 0; k < 22; k++) begin
      bit [31:0] mask = 32'h0000_00FF;
      if (k == 11 || k == 18) mask = 32'h0000_FFFF;
      if (k == 21) mask = 32'h0000_003F;
      add_reg(timing_names[k], REG_TIMING + 12'(4 * k), timing_reset[k], mask, REG_RW);
    end

    for (int r = 0; r < 5; r++) begin
      add_reg($sformatf("QOS_WEIGHT%0d", r), REG_QOS_WEIGHT + 12'(4 * r), 32'd1, 32'h0000_00FF,
              REG_RW);
    end
    add_reg("QOS_QUANTUM",      REG_QOS_QUANTUM,  32'd64,        32'h0000_00FF, REG_RW);
    add_reg("QOS_DEFICIT_CAP",  REG_QOS_DEFICIT,  32'd1024,      32'h0000_FFFF, REG_RW);
    add_reg("QOS_AGE_CAP",      REG_QOS_AGE_CAP,  32'd1024,      32'h0000_0FFF, REG_RW);
    for (int r = 0; r < 5; r++) begin
      add_reg($sformatf("QOS_RESERVE%0d", r), REG_QOS_RESERVE + 12'(4 * r),
              (r == 4) ? 32'h0000_0404 : 32'h0000_0408, 32'h0000_1F3F, REG_RW);
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      add_reg($sformatf("PARTITION%0d", p), REG_PARTITION + 12'(4 * p), 32'h0000_F003,
              32'h0000_FF03, REG_RW);
    end
    add_reg("WR_WATERMARK",     REG_WR_WATERMARK, 32'h0000_0818, 32'h0000_3F3F, REG_RW);
    add_reg("WR_AGE_CAP",       REG_WR_AGE_CAP,   32'd256,       32'h0000_0FFF, REG_RW);
    add_reg("HIT_CAP",          REG_HIT_CAP,      32'd16,        32'h0000_003F, REG_RW);
    add_reg("ROW_AGE",          REG_ROW_AGE,      32'd512,       32'h0000_0FFF, REG_RW);
    add_reg("REF_CTRL",         REG_REF_CTRL,     32'd4,         32'h0000_000F, REG_RW);
    add_reg("DRIFT_PERIOD",     REG_DRIFT_PERIOD, 32'd2800,      32'h00FF_FFFF, REG_RW);
    add_reg("DRIFT_BUDGET",     REG_DRIFT_BUDGET, 32'd32,        32'h0000_FFFF, REG_RW);
    add_reg("ECC_LOG_ADDR",     REG_ECC_LOG_ADDR, 32'h0,         32'h0,         REG_RO);
    add_reg("ECC_LOG_INFO",     REG_ECC_LOG_INFO, 32'h0,         32'h0,         REG_LOG);
    add_reg("ECC_CORR_COUNT",   REG_ECC_CORR,     32'h0,         32'h0,         REG_CLEAR);
    add_reg("ECC_UNCORR_COUNT", REG_ECC_UNCORR,   32'h0,         32'h0,         REG_CLEAR);
    for (int p = 0; p < NUM_PORTS; p++) begin
      bit [11:0] base = REG_PORT_COUNTERS + 12'(32 * p);
      add_reg($sformatf("PORT_RD_BEATS%0d", p),   base + 12'h00, 32'h0, 32'h0, REG_CLEAR);
      add_reg($sformatf("PORT_WR_BEATS%0d", p),   base + 12'h04, 32'h0, 32'h0, REG_CLEAR);
      add_reg($sformatf("PORT_RD_BURSTS%0d", p),  base + 12'h08, 32'h0, 32'h0, REG_CLEAR);
      add_reg($sformatf("PORT_RD_LAT_SUM%0d", p), base + 12'h0C, 32'h0, 32'h0, REG_CLEAR);
      add_reg($sformatf("PORT_RD_LAT_MAX%0d", p), base + 12'h10, 32'h0, 32'h0, REG_CLEAR);
    end
  endfunction

  function bit reg_listed(bit [11:0] addr);
    return reg_by_addr.exists(addr);
  endfunction

  function bit [11:0] port_counter(int port, int index);
    return REG_PORT_COUNTERS + 12'(32 * port + 4 * index);
  endfunction

  // Channel-local address of a block index
  static function bit [29:0] block_addr(int unsigned block);
    return 30'(block) << 6;
  endfunction

endclass
