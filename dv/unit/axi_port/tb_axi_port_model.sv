// =============================================================================
// tb_axi_port_model.sv : burst and piece model of one AXI port
// =============================================================================

package tb_axi_port_model_pkg;

  localparam int BLOCK = 64;
  localparam int PAGE = 4096;

  typedef class tb_burst;

  // One 64-byte piece of a burst
  class tb_piece;
    tb_burst         burst;
    int              index;
    int              pc;
    bit      [ 29:0] block;
    int              slot;
    bit      [511:0] data;
    bit      [ 63:0] strb;
    bit              written;
    bit              returned;
    bit      [511:0] rdata;
    bit              rerr;
    longint          back_cycle;

    function new(tb_burst burst, int index, bit [29:0] block);
      this.burst      = burst;
      this.index      = index;
      this.block      = block;
      this.pc         = block[12];
      this.data       = '0;
      this.strb       = '0;
      this.written    = 0;
      this.returned   = 0;
      this.rdata      = '0;
      this.rerr       = 0;
      this.back_cycle = -1;
    endfunction

    function bit [3:0] bank();
      return {block[15], block[6], block[14:13]};
    endfunction

    function bit [13:0] row();
      return block[29:16];
    endfunction

    function bit [4:0] col();
      return block[11:7];
    endfunction

    function bit [7:0] word_en();
      for (int w = 0; w < 8; w++) word_en[w] = |strb[8*w+:8];
    endfunction

    function bit [7:0] word_partial();
      for (int w = 0; w < 8; w++) word_partial[w] = (|strb[8*w+:8]) && !(&strb[8*w+:8]);
    endfunction
  endclass

  // One AXI burst with its expected decode
  class tb_burst;
    int              uid;
    bit              is_write;
    int              id;
    bit      [ 29:0] addr;
    int              len;
    int              size;
    int              kind;
    bit              user;

    bit              error;
    bit              row;
    int              pc;
    bit      [ 29:0] beat_addr    [];
    int              beat_piece   [];
    tb_piece         pieces       [$ ];

    bit      [511:0] wdata        [];
    bit      [ 63:0] wstrb        [];

    longint          accept_cycle;
    bit              accepted;
    bit              wlast_done;
    int              granted;
    int              written;
    bit              row_started;
    int              dut_burst;

    function new(int uid, bit is_write, int id, bit [29:0] addr, int len, int size, int kind,
                 bit user);
      this.uid         = uid;
      this.is_write    = is_write;
      this.id          = id;
      this.addr        = addr;
      this.len         = len;
      this.size        = size;
      this.kind        = kind;
      this.user        = user;
      this.accepted    = 0;
      this.wlast_done  = 0;
      this.granted     = 0;
      this.written     = 0;
      this.row_started = 0;
      this.dut_burst   = -1;
      decode();
    endfunction

    // Beat addresses as the AXI rules give them
    function void walk();
      int            bytes;
      int            beats;
      longint        aligned;
      longint        total;
      longint        lower;
      longint        a;
      bit     [29:0] prev;
      bytes = 1 << size;
      beats = len + 1;
      aligned = (longint'(addr) / bytes) * bytes;
      total = longint'(bytes) * beats;
      lower = (longint'(addr) / total) * total;
      beat_addr = new[beats];
      beat_piece = new[beats];
      pieces.delete();
      for (int i = 0; i < beats; i++) begin
        case (kind)
          0: a = addr;
          1: a = (i == 0) ? longint'(addr) : aligned + longint'(i) * bytes;
          default: begin
            a = longint'(addr) + longint'(i) * bytes;
            if (a >= lower + total) a = a - total;
          end
        endcase
        beat_addr[i] = a[29:0];
        if (i == 0 || (beat_addr[i][29:6] != prev[29:6])) begin
          tb_piece p;
          p = new(this, pieces.size(), {beat_addr[i][29:6], 6'b0});
          pieces.push_back(p);
        end
        beat_piece[i] = pieces.size() - 1;
        prev = beat_addr[i];
      end
    endfunction

    function bit in_range(bit [3:0] bank, bit [15:0] part);
      return (bank >= part[11:8]) && (bank <= part[15:12]);
    endfunction

    function void decode();
      int     bytes;
      longint aligned;
      bit     illegal;
      bytes   = 1 << size;
      aligned = (longint'(addr) / bytes) * bytes;
      illegal = 0;
      if (size > 6) illegal = 1;
      if (kind == 3) illegal = 1;
      if (kind == 0 && len > 15) illegal = 1;
      if (kind == 2 && !(len == 1 || len == 3 || len == 7 || len == 15)) illegal = 1;
      if (kind == 2 && (addr % bytes) != 0) illegal = 1;
      if (kind == 1 && ((aligned + longint'(len) * bytes) / PAGE) != (longint'(addr) / PAGE)) begin
        illegal = 1;
      end
      row = user && (addr[11:0] == 0) && (len == 63) && (size == 6) && (kind == 1);
      pc = addr[12];
      error = illegal;
      if (!illegal) walk();
      else pieces.delete();
    endfunction

    // Firewall against a partition {bank_hi, bank_lo, 6'b0, pc_mask}
    function void firewall(bit [15:0] part);
      bit ok;
      bit [3:0] bank_a;
      if (error) begin
        pieces.delete();
        return;
      end
      ok = part[pc];
      bank_a = {addr[15], 1'b0, addr[14:13]};
      if (row) begin
        ok = ok && in_range(bank_a, part) && in_range(bank_a + 4'd4, part);
      end
      foreach (pieces[k]) ok = ok && in_range(pieces[k].bank(), part);
      if (addr[29:13] == '1) ok = 0;
      if (!ok) begin
        error = 1;
        pieces.delete();
      end
    endfunction

    // Byte lanes of a beat
    function bit [63:0] lanes(int i);
      int bytes;
      int lo;
      int hi;
      bytes = (size > 6) ? 64 : (1 << size);
      lo = beat_addr.size() > 0 ? beat_addr[i] % BLOCK : addr % BLOCK;
      hi = (beat_addr.size() > 0 ? ((beat_addr[i] / bytes) * bytes) % BLOCK
                                 : ((addr / bytes) * bytes) % BLOCK) + bytes - 1;
      if (hi > 63) hi = 63;
      lanes = '0;
      for (int b = lo; b <= hi; b++) lanes[b] = 1'b1;
    endfunction

    // Cycle in which the last piece's data reached the return buffer, or -1
    function longint all_back();
      longint last;
      last = -1;
      foreach (pieces[k]) begin
        if (pieces[k].back_cycle < 0) return -1;
        if (pieces[k].back_cycle > last) last = pieces[k].back_cycle;
      end
      return last;
    endfunction

    // Merged data of each write piece, later beat wins
    function void merge();
      foreach (pieces[k]) begin
        pieces[k].data = '0;
        pieces[k].strb = '0;
      end
      if (error) return;
      for (int i = 0; i <= len; i++) begin
        tb_piece p;
        p = pieces[beat_piece[i]];
        for (int b = 0; b < 64; b++) begin
          if (wstrb[i][b]) begin
            p.data[8*b+:8] = wdata[i][8*b+:8];
            p.strb[b] = 1'b1;
          end
        end
      end
    endfunction

    // Every piece admitted
    function bit all_granted();
      return error || (granted == pieces.size());
    endfunction

    // Started on the device: admitted, and chosen for a RD_row
    function bit started();
      return error || ((granted == pieces.size()) && (!row || row_started));
    endfunction
  endclass

endpackage
