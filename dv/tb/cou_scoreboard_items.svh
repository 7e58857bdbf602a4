// =============================================================================
// cou_scoreboard_items.svh : pieces, outcomes and bursts of the scoreboard
// =============================================================================

// =============================================================================
// Write piece in flight to one block
// =============================================================================
class cou_sb_write;
  int unsigned block;
  int          slot;
  int          port;
  int          uid;
  longint      seq;
  bit [63:0]   strb;
  bit [511:0]  data;
endclass

// =============================================================================
// Read piece waiting for its first beat
// =============================================================================
class cou_sb_read;
  int unsigned block;
  int          port;
  bit [5:0]    id;
  int          serial;
  bit          row;
  bit          seen;
  bit [511:0]  seen_data;
  bit [1:0]    seen_resp;
  cou_ref_read candidates[string];

  function void add(cou_ref_read c);
    candidates[read_key(c)] = c;
  endfunction

  static function string read_key(cou_ref_read r);
    return $sformatf("%h_%h_%0d_%0d", r.data & expand(r.checked), r.checked, r.slverr, r.any_resp);
  endfunction

  static function bit [511:0] expand(bit [63:0] bytes);
    bit [511:0] mask;
    for (int k = 0; k < 64; k++) mask[8*k +: 8] = {8{bytes[k]}};
    return mask;
  endfunction

  static function bit accepts(cou_ref_read c, bit [511:0] data, bit [1:0] resp);
    bit resp_ok = c.any_resp || (resp == (c.slverr ? 2'b10 : 2'b00));
    return resp_ok && (((data ^ c.data) & expand(c.checked)) == '0);
  endfunction
endclass

// =============================================================================
// One admission-order outcome
// =============================================================================
// The writes applied so far, the block value and its index, and for each
// open read that has been admitted the index of the value it was admitted with.
class cou_sb_state;
  bit [63:0]    applied;
  cou_ref_value value;
  int           value_index;
  int           got[int];

  function string key();
    string k = $sformatf("%h_%0d", applied, value_index);
    foreach (got[serial]) k = {k, $sformatf("/%0d:%0d", serial, got[serial])};
    return k;
  endfunction

  function cou_sb_state copy();
    cou_sb_state n = new();
    n.applied     = applied;
    n.value       = value;
    n.value_index = value_index;
    n.got         = got;
    return n;
  endfunction
endclass

// =============================================================================
// Tracked block with writes or reads in flight
// =============================================================================
class cou_sb_block;
  int unsigned block;
  cou_sb_write writes[$];
  cou_sb_state states[$];
  cou_sb_read  reads[$];
  bit [63:0]   used_slots;
  bit          loose;
endclass

// =============================================================================
// Burst waiting for its response
// =============================================================================
class cou_sb_burst;
  cou_axi_txn   txn;
  cou_ref_burst decoded;
  int           beat;
  bit           w_done;
  longint       w_done_cycle;
  cou_sb_read   reads[$];
  cou_sb_write  writes[$];
endclass
