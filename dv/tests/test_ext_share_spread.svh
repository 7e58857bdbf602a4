// =============================================================================
// test_ext_share_spread.svh : shares at 8/4/2/2 over the whole row space
// =============================================================================

// =============================================================================
// shares_8422_col_spread
// =============================================================================
// Weights 8/4/2/2. Every port keeps eight 8-beat reads (ARLEN 7, ARSIZE 6,
// INCR, ARUSER 0) waiting on AR, each at a random pseudo-channel, VBA, row
// and 512-byte offset of its 4 KB block, with IDs random in 0 to 7 and
// RREADY always high. The R beats of one 100,000-cycle window after 5,000
// cycles must give each port a share within 5% of 0.500, 0.250, 0.125 and
// 0.125, and every beat is checked by the scoreboard.
task automatic test_ext_shares_col_spread(cou_env env);
  ext_row_shares(env, "SHARES_8422_COL_SPREAD", 0, 0, 1, 7, 1);
endtask

// =============================================================================
// shares_8422_mix_drawn
// =============================================================================
// Weights 8/4/2/2. Every port keeps eight reads waiting on AR, each an RD_row
// (4 KB aligned, ARLEN 63, ARSIZE 6, INCR, ARUSER 1) with probability 1/9
// and otherwise an 8-beat read (ARLEN 7, ARSIZE 6, INCR, ARUSER 0) at a
// random 512-byte offset of a random 4 KB block, so that about half of the
// data is in rows. Pseudo-channels, VBAs and rows are random over the whole
// row space and every ID is random in 0 to 7. RREADY is always high. The
// window and the limits are those of shares_8422_col_spread.
task automatic test_ext_shares_mix_drawn(cou_env env);
  ext_row_shares(env, "SHARES_8422_MIX_DRAWN", 0, 8, 1, 7, 0, 7, 1);
endtask
