// =============================================================================
// test_ext_share_spread.svh : shares at 8/4/2/2 with 64-byte reads alone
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
