// =============================================================================
// tb_refresh_model_pkg.sv : reference model of the refresh schedule
// =============================================================================

package tb_refresh_model_pkg;
  import cou_pkg::*;

  localparam int CAP_LIMIT = 7;
  localparam int SWEEP_REFS = 2 * NUM_VBAS;
  localparam int SEQUENCE_SLOTS = 64;
  localparam int OFFER_ALLOWANCE = 16;

  function automatic int ceil_half(int value);
    return (value + 1) / 2;
  endfunction

  function automatic int bank_a_of(int vba);
    return ((vba >> 2) << 3) | (vba & 3);
  endfunction

  function automatic int bank_b_of(int vba);
    return bank_a_of(vba) + 4;
  endfunction

  function automatic int vba_of(int bank);
    return ((bank >> 3) << 2) | (bank & 3);
  endfunction

  // Bound on a forced batch, in controller cycles, from the specification
  function automatic int cap_bound(timing_t t);
    int rcd;
    rcd = (t.t_rcdrd > t.t_rcdwr) ? int'(t.t_rcdrd) : int'(t.t_rcdwr);
    return 2 * SEQUENCE_SLOTS + OFFER_ALLOWANCE
         + ceil_half(int'(t.t_rrds) + rcd + int'(t.wl) + 2 + int'(t.t_wr) + int'(t.t_rp)
                     + int'(t.t_rrefd));
  endfunction

  // ===========================================================================
  // Expected schedule
  // ===========================================================================
  // step() is called once per cycle with the inputs the engine saw in that
  // cycle and the grant given; the fields then describe the next cycle.
  class refresh_model;
    // Schedule state during the current cycle
    bit  swept;
    int  sweep_refs;
    bit  run_last;
    int  next_tick;
    int  owed;
    int  cap_eff;
    int  ref_count;
    bit  in_window;
    int  window_vba;
    bit  head_forced;
    bit  batch_forced;
    int  forced_since;
    int  batch_forced_since;
    bit  batch_sweep;
    int  refreshing_until[NUM_VBAS];
    int  window_start[NUM_VBAS];

    // Results of the last step
    bit  tick;
    bit  run;
    bit  forced;
    bit  exp_postpone;
    bit  exp_forced_inc;
    int  forced_wait;

    // Totals
    int  ticks;
    int  batches;
    int  postponements;
    int  forced_batches;
    int  max_forced_wait;

    int  vba_count;

    function new();
      vba_count = NUM_VBAS;
      reset();
      max_forced_wait = 0;
      ticks           = 0;
      batches         = 0;
      postponements   = 0;
      forced_batches  = 0;
    endfunction

    // Core reset: the schedule is lost, the DRAM timing is not
    function void reset();
      swept        = 0;
      sweep_refs   = 0;
      run_last     = 0;
      next_tick    = 0;
      owed         = 0;
      cap_eff      = 0;
      ref_count    = 0;
      in_window    = 0;
      window_vba   = 0;
      head_forced  = 0;
      batch_forced = 0;
      forced_since = -1;
      batch_forced_since = -1;
      batch_sweep  = 0;
      for (int v = 0; v < vba_count; v++) begin
        refreshing_until[v] = -1;
        window_start[v]     = -1;
      end
    endfunction

    // VBA of the next batch not yet started
    function int head_vba();
      return ((ref_count + 1) / 2) % NUM_VBAS;
    endfunction

    // Bank of the next REFPB in order
    function int next_bank();
      int vba;
      vba = (ref_count / 2) % NUM_VBAS;
      return (ref_count % 2) ? bank_b_of(vba) : bank_a_of(vba);
    endfunction

    function bit refreshing(int vba, int cycle);
      return (window_start[vba] >= 0 && cycle > window_start[vba]) || (cycle <= refreshing_until[vba]);
    endfunction

    // Conditions of the current cycle that do not depend on the grant
    function void evaluate(int cycle, bit refresh_en, int t_refipb);
      run    = swept && refresh_en;
      tick   = 0;
      if (run && !run_last) next_tick = cycle + t_refipb - 1;
      if (run && cycle == next_tick) tick = 1;
      forced = run && (owed > cap_eff);
      if (forced && !head_forced) begin
        head_forced  = 1;
        forced_since = cycle;
      end
    endfunction

    // Commit the current cycle
    // head_offered: the head batch has started to be offered, so a forced
    // batch stays forced when refresh_en clears
    function void step(int cycle, bit refresh_en, int ref_cap, int t_refipb, int t_rfcpb,
                       bit grant, int grant_phase, bit head_offered);
      bit first;
      bit dec;
      exp_postpone   = 0;
      exp_forced_inc = 0;
      forced_wait    = -1;
      first          = grant && (ref_count % 2 == 0);
      dec            = first && swept && (owed > 0);

      if (tick) begin
        ticks++;
        next_tick = cycle + t_refipb;
        if (owed - int'(dec) >= 1) begin
          exp_postpone = 1;
          postponements++;
        end
      end

      if (grant) begin
        int vba;
        vba = (ref_count / 2) % NUM_VBAS;
        if (first) begin
          in_window          = 1;
          window_vba         = vba;
          window_start[vba]  = cycle;
          batch_sweep        = !swept;
          batch_forced       = head_forced || forced;
          batch_forced_since = head_forced ? forced_since : (forced ? cycle : -1);
          forced_since       = -1;
          if (swept) begin
            batches++;
            if (batch_forced) begin
              exp_forced_inc = 1;
              forced_batches++;
            end
          end
          head_forced  = 0;
        end else begin
          in_window              = 0;
          window_start[vba]      = -1;
          refreshing_until[vba]  = cycle + ceil_half(grant_phase + t_rfcpb) - 1;
          if (batch_forced && swept && batch_forced_since >= 0) begin
            forced_wait = cycle - batch_forced_since;
            if (forced_wait > max_forced_wait) max_forced_wait = forced_wait;
          end
          if (!swept) begin
            sweep_refs += 2;
          end
        end
        ref_count++;
      end

      if (!run) begin
        owed = 0;
        if (!head_offered) begin
          head_forced  = 0;
          forced_since = -1;
        end
      end else begin
        owed = owed + int'(tick) - int'(dec);
      end
      run_last = run;
      cap_eff  = (ref_cap > CAP_LIMIT) ? CAP_LIMIT : ref_cap;
      if (!swept && grant && !first && sweep_refs == SWEEP_REFS) swept = 1;
    endfunction
  endclass

endpackage
