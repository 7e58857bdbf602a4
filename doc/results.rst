.. ============================================================================
.. results.rst : Courante-HBMC measured results and known issues
.. ============================================================================

######################################
Courante-HBMC measured results
######################################

.. sectnum::

Results
=======

The table below gives every measured figure of this release in full, with the
make target that measured it and, where a figure changed with the design,
the figure it replaced. Simulation figures are from the top-level suite
(``make test-top``) unless a unit testbench is named. The README gives the
same results in short. Rows that name commit 1319d0c or the ``.ci/run`` of
this release, and the share and drift rows, give the figures of that run.
The other rows give the figures of their own, earlier runs; the CI run of
this release passed every one of those tests, and its logs give figures
that differ from them by up to a quarter (for example row_then_col_read,
worst 419 cycles for a read of the same ID against 324 given below, and
read_stream_bw 1.933 beats per cycle against 1.964).

.. list-table:: Measured results
   :header-rows: 1
   :widths: 22 16 46 16

   * - Target or check
     - Requirement
     - Measured
     - Make target
   * - Row streaming, 4 KB RD_row on both pseudo-channels, refresh on, reset timings
     - at least 90% data-bus utilization
     - 99.97% over 100,000 cycles (48 x tREFIpb, 96 REFPB)
     - ``make test-top`` (row_stream_refresh)
   * - Refresh overhead: data-bus cycles lost with refresh on against the same stream with refresh off
     - at most 3.7%
     - 0.03% (99.97% on, 100.00% off), because a batch blocks one VBA while the stream runs on the others
     - ``make test-top`` (row_stream_refresh)
   * - Row streaming, refresh off
     - reported
     - 100.00% over 40,000 cycles, 1,250 RD_row sequences
     - ``make test-top`` (row_stream_util)
   * - Row streaming at odd timings (tRRDS 5, tRCDRD 17, tRREFD 11 tCK), refresh on
     - no break in the spacing
     - 100.00%, 0 of 1,250 sequences with a column gap
     - ``make test-top`` (row_stream_odd)
   * - Requirements' row examples (AR 0x0004_2000, len 63, 64 B, ARUSER.row; AW/W likewise)
     - one RD_row or WR_row; 64 column requests with the hint clear or unaligned; demotion of a partially strobed WR_row
     - exactly one sequence at the PHY (two ACTs, 64 alternating columns, RDA/WRA last on each bank); the other forms as 64 column commands; data checked
     - ``make test-top`` (row_ar_example, row_aw_example)
   * - 64-byte reads on a weight-2 port while another port streams rows on both pseudo-channels, rows to the reader's VBA included, refresh on at a cap of one batch, measured from ARVALID to the first R beat
     - at most 600 cycles
     - worst 208, 175 and 247 cycles over three seeds, 0 over 600, one forced batch in each; the bound monitor found none above the specification's 507
     - ``make test-top`` (row_read_latency)
   * - The same with a weight-1 reader and refresh at a cap of 0, so that batches of the reader's own VBA are forced during its waits
     - at most 600 cycles
     - worst 313 and 361 cycles over two seeds, 0 over 600, REF_FORCED 28 in each
     - ``make test-top`` (row_read_latency_forced)
   * - The same with a weight-1 reader whose VBA a weight-1 or weight-2 port keeps full of RD_row while weight-8 and weight-4 ports stream rows to the other VBAs, 96 reads per seed at random arrival times
     - at most 600 cycles
     - worst 235, 200, 217 and 199 cycles over four seeds, 0 of 384 reads over 600
     - ``make test-top`` (row_read_latency_passes)
   * - Lone 64-byte read on an idle controller, to a closed bank, reset timings, from the AR handshake to the R beat
     - the specification's 43 cycles (Read data)
     - 43 cycles for 19 of 20 reads, one to each of 20 banks with 200 quiet cycles before each from STATUS.ready (seeds 62, 63 and 64 alike); the other read took 198 cycles, which is 43 plus the 154 cycles of a refresh batch, and the run holds one batch per pseudo-channel after the sweep (18 REFPB each)
     - ``make test-top`` (read_latency_idle)
   * - RD_row of a weight-1 port to a VBA of its own on PC0 while weight-8 and weight-4 ports stream RD_row to the other VBAs of PC0 and two ports keep up to three 64-byte reads each on the VBAs with queued rows, 64 victims per seed
     - no bound given for the RD_row; every burst completes with data checked; the 64-byte reads at most 600 cycles
     - worst 1,288, 1,487 and 1,338 cycles from ARVALID to the first R beat (1,351, 1,550 and 1,401 to RLAST) over seeds 245 to 247, every burst done with data checked; 64-byte reads worst 1,185, 1,215 and 1,209 cycles, 91 of 1,914, 95 of 1,966 and 89 of 1,904 over 600, missed (known issue). The row entry class holds port 3's row read at admission for at most 128 cycles; the figures before it were 1,196, 1,201 and 1,185
     - ``make test-top`` (row_overdue_claims)
   * - Shares at 8/4/2/2, all ports saturated with 64-byte reads, every 100,000-cycle window on a 10,000-cycle step
     - each within 5% of its weight share
     - window 0: 0.4989/0.2496/0.1263/0.1252 at 1.983 beats per cycle; worst relative error 2.48% over 11 windows (port 2, 0.1281, seed 1)
     - ``make test-top`` (shares_8422)
   * - Shares at 8/4/2/2, every port streaming RD_row, each port kept backlogged on AR
     - each within 5% of its weight share
     - window 0: 0.4996/0.2504/0.1249/0.1251 at 1.999 beats per cycle; port 0 between 0.4996 and 0.5000 over 11 windows, worst relative error 0.48% (seed 212); 0.4857 to 0.4893 before the row entry class, 0.250 to 0.305 before return space was reserved at read start and rows of one VBA were chosen by weight
     - ``make test-top`` (shares_8422_rows)
   * - Shares at 8/4/2/2, half of the bursts RD_row and the rest 8-beat column reads
     - each within 5% of its weight share
     - window 0: 0.4890/0.2578/0.1247/0.1285 at 1.946 beats per cycle; port 0 between 0.4868 and 0.4904 over 11 windows, worst relative error 4.88% (port 2, 0.1311, window 10, seed 213); 0.4435 to 0.4476 before the row entry class and the maintenance reservation of four entries
     - ``make test-top`` (shares_8422_mix)
   * - Column read of ID 1 behind two RD_row of ID 1 to one 4 KB block, beside column reads and RD_row of two ports on the block's VBA and column writes and a WR_row of a third to the block, 60 rounds at the reset refresh settings and 60 at a short T_REFIPB with REF_CTRL.cap 0
     - no read of an ID returns older data than an earlier read of that ID, and the column read issues after the last column command of the second row sequence
     - passes in seeds 281, 282, 284 and 286: 120 rounds each, no column read of ID 1 before the end of the second row sequence, and, while the second row waited, column commands to its VBA in 96 rounds and REFPB to it in 19 (seed 281), with every R beat checked. Before a row read's start was reported at its ACT A, 5 of 6 seeds (281 to 286) failed: the second RD_row of ID 1 returned older data than the first, or the column read issued its RD 14 tCK before the second row's ACT A and returned older data (seed 286)
     - ``make test-top`` (row_choice_return)
   * - Mixed row and column traffic of every burst kind over eight 4 KB blocks at weights 8/3/2/0/2, QOS_QUANTUM 255, QOS_DEFICIT_CAP 3492, the reservations 0x906/0x50F/0x000/0x80B/0x309, random valid and ready delays, 200,000 cycles
     - no pseudo-channel stops, data checked
     - no stop: the longest gap in commands with bursts waiting was 376 cycles at QOS_AGE_CAP 1386 (seeds 301, 302) and 693 cycles at QOS_AGE_CAP 0 with refresh_en 0 (seeds 305, and 302 with assertions off), every burst answered and the data checked. Before background heads were admitted past weighted heads short of space, a_pc_progress fired in seeds 301, 302 and 305 and both pseudo-channels stopped for over 43,000 cycles in seed 302 with assertions off
     - ``make test-top`` (background_stop, background_stop_quiet)
   * - Lone reads and writes of a port with no reservation while the other requesters reserve a whole queue, and training while the ports reserve the whole read queue
     - every requester admitted into an idle queue within 600 cycles, training within 160,000 cycles
     - every lone read and write answered within 600 cycles in all six settings (seed 303), and training done after 146,130 cycles (seed 304). Before a requester holding no entry could take a free one, none of the lone reads and writes of ports 0 to 3 was answered and training was not done after 160,202 cycles
     - ``make test-top`` (reserve_full_queue, reserve_full_train)
   * - Weight rewrite with rows queued, port 2 from weight 1 to 8
     - share rises
     - 0.2482 before, 0.4972 after, at 1.999 and 1.998 beats per cycle (seed 214)
     - ``make test-top`` (weight_rewrite_rows)
   * - 64-byte read after the B of a write to its block, under row load
     - at most 600 cycles
     - worst 164 cycles from ARVALID, mean 130 (column load worst 120)
     - ``make test-top`` (write_read_load)
   * - 64-byte reads behind three write streams on PC0
     - at most 600 cycles
     - worst 325 and 318 cycles over two seeds
     - ``make test-top`` (read_behind_write_stream)
   * - Write issue once urgent and the oldest queued write (a bound of the specification derived from the urgent-write rule, 235 cycles at reset values)
     - within the bound
     - worst 58 cycles over 24 writes under a read flood (full_queues), worst 0 and 38 cycles over 11,276 and 11,595 writes behind write streams (read_behind_write_stream); B to the device at most 331 cycles
     - ``make test-top`` (full_queues, read_behind_write_stream)
   * - Crossed admission pattern of two ports of one ID, and a port alternating RD_row and 64-byte reads while its R channel stalls (counterexamples of the admission model)
     - no deadlock, R in ID order, data checked
     - 12 rounds, worst round 1,949 cycles against the test's limit of 12,000, 7,032 R beats checked, 0 errors
     - ``make test-top`` (row_adm_crossed)
   * - A RD_row and a 64-byte read beside a stalled port's row that cannot reserve
     - row start within 21,128 cycles, read within 600
     - ACT A 10 cycles after the AR handshake; R beat 43 cycles after ARVALID
     - ``make test-top`` (row_adm_stall_vba, row_adm_stall_token)
   * - RD_row streams of ports 0 to 2 at weights 8/4/2 over both pseudo-channels, each kept backlogged on AR, while port 3 holds RREADY low with RD_row outstanding, every 100,000-cycle window of 150,000 cycles on a 10,000-cycle step, then training started and port 3 released
     - shares among ports 0 to 2 within 5% of their target shares, 0.500/0.333/0.167 with port 0 capped at the half of the channel that its R channel carries; data bus busy (90%); training within 160,000 cycles; every beat of port 3 after its release
     - 0.5010/0.3327/0.1663 in window 0, worst relative error 0.35% over 6 windows; data bus 99.77% busy over 150,000 cycles; training 139,217 cycles from the train_start write to init_done, 111 of them draining before the first MRS on PC0; all 2,240 R beats of port 3 after its release (seed 251). Before the capped rule the test held the shares to the weight shares 0.571/0.286/0.143 and failed
     - ``make test-top`` (rready_stall_rows)
   * - Weight rewrite of port 1 from 1 to 8 while it alternates RD_row and 64-byte reads on one AXI ID and ports 0, 2 and 3 stream RD_row, rows and reads of the ID queued at the APB write
     - no deadlock, R in ID order, data checked, shares move toward the new target shares (0.167/0.500/0.167/0.167, port 1 capped at the half that its R channel carries)
     - every burst done with data checked (850 and 832 bursts of the ID over seeds 252 and 253); port 1 share 0.2497 to 0.4160 and 0.2510 to 0.4011 against a target share of 0.5000, summed distance of the four shares to the new target shares 0.501 to 0.168 and 0.498 to 0.198
     - ``make sim-top-row``, dv/run_tests.sh (weight_rewrite_rows_mixed_id)
   * - Shares at 8/4/2/2, every port keeping eight RD_row waiting on AR, each to a random pseudo-channel, VBA and row, IDs random in 0 to 3, one 100,000-cycle window after 5,000 cycles
     - each within 5% of its weight share
     - 0.4937/0.2513/0.1283/0.1267 at 1.856 R beats per cycle (seed 412); 0.4462 before the row entry class
     - ``make test-top`` (shares_8422_rows_random)
   * - Shares at 8/4/2/2, RD_row with one ID per port, rows alternating between the pseudo-channels
     - each within 5% of its weight share
     - 0.4993/0.2504/0.1252/0.1251 at 1.994 R beats per cycle (seed 413); 0.3331/0.3334/0.1668/0.1668 before the refill hold after a row admission
     - ``make test-top`` (shares_8422_rows_one_id)
   * - Shares at 8/4/2/2, one RD_row per eight 8-beat column reads, random blocks, IDs random in 0 to 3
     - each within 5% of its weight share
     - 0.2776/0.2557/0.2329/0.2337 at 1.770 R beats per cycle (seed 414); missed (known issue)
     - ``make test-top`` (shares_8422_mix_random)
   * - Weight of port 1 lowered and raised eight times, 300 to 500 cycles apart, with four RD_row queued per port on random VBAs, design assertions on
     - the share falls toward the new target share, data checked
     - 8 to 3 at weights 2/x/2/2 (port 1 varied): 0.4059 to 0.3505 (target 0.5000 and 0.3333); 8 to 2: 0.4029 to 0.2687 (0.5000 and 0.2500); 1 to 0: 0.1447 to 0.0828 (0.1429 and 0), the weight-0 port served while the weighted row heads wait for row entries (seeds 409 to 411)
     - ``make test-top`` (weight_lower_rows)
   * - Timing registers rewritten every 200 to 500 cycles under random row and column traffic (T_CCDS and T_CCDL within their relation, T_RTP 8 and 5, T_RTW 6, 3 and 8, and all together), design assertions on
     - no command breaks the value that applied when its interval began, data checked
     - 67 to 76 writes per run, 22 to 30 of them lowering a value, about 26,000 R beats checked per run, 0 device-model errors and no assertion (seeds 405 to 408)
     - ``make test-top`` (timing_rewrite_live)
   * - APB read of ID and write of QOS_WEIGHT1 met by a 40-cycle core reset started at each core cycle from the setup phase on, i_pclk 7,013 ps and 10 ns
     - completion after the reset with PSLVERR and no effect or OKAY and the access's response, or, for an access the core had made, OKAY within four i_pclk cycles of the reset's start
     - 124 resets met a transfer; 25 completed inside the reset, at most 3.42, 3.51, 3.37 and 3.49 i_pclk cycles in (seeds 401 to 404), each with OKAY, 0x434F_0100 for the reads and the register back at its reset value for the writes; the rest after the reset with an allowed response
     - ``make test-top`` (apb_core_reset_read, apb_core_reset_write)
   * - Core reset in the middle of 8/4/2/2 RD_row streams with 64-byte reads, and a 64-byte read, a RD_row and a 64-byte write presented in the first cycle after the reset
     - each accepted in that cycle and completed with its data checked; no response from before the reset
     - all three accepted in the first cycle in both seeds; read 533, RD_row 624 and write B 399 cycles after the reset; exactly the 66 R beats and one B of the new bursts after the reset, with 32 and 38 stream rows abandoned
     - ``make test-top`` (reset_mid_row_stream)
   * - Four 64-byte reads of a weight-2 port queued at once to four VBAs of PC0 that each hold two queued RD_row of ports 0, 1 and 3 (weights 8, 4 and 2), 40 rounds per seed
     - every read within 600 cycles from ARVALID to the R beat; every RD_row within the row start bound (21,128 cycles)
     - reads worst 272 and 251 cycles over seeds 256 and 257, 0 of 160 over 600; RD_row worst 1,832 and 2,117 cycles from the AR handshake to ACT A, 0 over the bound
     - ``make test-top`` (row_claims_four_deep)
   * - 64-byte reads of a weight-2 port every 70 cycles to the VBA of the youngest queued RD_row while ports 0, 1 and 3 (weights 8, 4 and 1) stream RD_row on PC0, 400 reads per seed
     - every read within 600 cycles; every RD_row within the row start bound
     - reads worst 240 and 239 cycles over seeds 258 and 259, 0 of 400 over 600; RD_row worst 2,200 and 2,243 cycles from the AR handshake to ACT A, 0 over the bound
     - ``make test-top`` (row_aged_pattern)
   * - RD_row stream of port 1 at a 64 KB stride on VBA 7 of PC0 while port 3 (weight 2) issues 64-byte reads to that VBA and the drift tracker probes it (review finding 20)
     - each read within 600 cycles; probes within their interval
     - 150 and 147 reads, worst 120 cycles from ARVALID to the R beat, 0 over 600; 180 PC0 tracking bursts over about 40,600 cycles (seeds 1 and 2)
     - ``make test-top`` (row_one_vba_stream)
   * - A RD_row X and then a 64-byte read Z on PC0 of a weight-2 port while weight-8 and weight-4 ports stream rows, Z of another ID and of the same ID (review finding 21), 16 rounds each
     - each read within 600 cycles, R in ID order
     - Z of another ID worst 197 and 195 cycles, of the same ID 324 and 304 cycles, 0 order errors (seeds 262 and 263)
     - ``make test-top`` (row_then_col_read)
   * - Port 3 holds RREADY low with an unstartable RD_row on VBA 4 while port 1 reads that VBA and writes the row's block with a 64-byte write and a WR_row, and training starts during the stall (review findings 22 to 24)
     - read within 600 cycles; writes complete; the stalled row reads the new contents; training within 160,000 cycles after the drain
     - read 63 cycles; WR_row B 72 and 64-byte write B 188 cycles after AWVALID; 0 of 64 beats of the stalled row differ from the new contents after release; training 139,089 cycles with a 137-cycle drain (seed 264)
     - ``make test-top`` (rready_stall_others)
   * - Port 1's RD_row X on VBA 1 of PC0 held off by 64-byte reads of ports 0 and 2 until it takes the aged-row token (ROW_AGE 1000), train_start written while those reads drain, and port 3's older RD_row E on VBA 2, parked while port 3 holds RREADY low, released during training and promoted by a 64-byte read of its ID
     - the holder drops the token at train_start, so after training the token goes to E as the earliest admitted aged row and E's sequence starts before X's
     - E first in both seeds: ACT A of E 10 cycles and of X 95 cycles after the last MRS on PC1, 0 REFPB of either VBA about the choice, training 139,472 and 139,473 cycles, every R beat checked (seeds 301 and 302). Before the token was dropped at train_start, X went first (ACT A at 10, E at 65)
     - ``make test-top`` (train_token_drop)
   * - WR_row to a VBA while its refresh batch is owed and while the batch closes it (the requirements' corner case)
     - row waits or goes first as specified, forced batch within its bound (179 cycles), every interval held, data read back
     - 156 WR_row on VBA 1; 46 admitted while the batch was owed and not forced, 44 of them ran before it and 2 after it because it was forced before their ACT A (the specification's sentence that such a WR_row runs first holds only while its batch is not forced, which its forced-batch rules imply but do not state); 1 port's WR_row head held between REFPB A and REFPB B; REFPB B 77 cycles after the batch was forced; 0 overlapping; every beat read back (seed 261). Cover points c_wr_row_refresh_due 46, c_wr_row_then_refresh_same_vba 1, c_wr_row_held_in_batch 5
     - ``make sim-top TESTS=row COVERAGE=1`` (row_wr_refresh_batch)
   * - Training while the maintenance requester can take only an empty read queue (ports reserve 16, 16, 16 and 15 read entries, the maintenance requester none)
     - training within 160,000 cycles with the outcome the specification's rules give
     - 146,514 cycles; PHY settings and TRAIN_RESULT as expected; the maintenance head short of a queue entry for 4,351 cycles on PC0 and 4,357 on PC1 while training ran (seed 271, c_space_during_training 8,708)
     - ``make sim-top TESTS=row COVERAGE=1`` (train_short_of_entries)
   * - Column read and write queues of both pseudo-channels filled (full_queues)
     - both queues of both pseudo-channels full, asserted by the test
     - with the maintenance reservation at 0, read queues full for 604 cycles and write queues for 374 on each pseudo-channel; at the reset reservations the peak is 60 and 28, short of full by the maintenance requester's four entries of each; urgent writes worst 58 cycles against 235
     - ``make test-top`` (full_queues)
   * - Four ports streaming 4 KB column reads, two per pseudo-channel
     - at least 1.8 beats per cycle, a target of the specification
     - 1.964 beats per cycle (0.490 to 0.492 per port), 1.89% and 1.74% of the cycles of PC0 and PC1 idle; 1.755 before the column scheduler's lead VBA
     - ``make sim-top TESTS=ext`` (read_stream_bw, seed 13)
   * - Refresh at its cap while column hits keep a bank open
     - batch within the stated bound (179 cycles), no deadlock
     - second REFPB at most 17 cycles after the batch was forced
     - ``make test-top`` (refresh_cap_hits)
   * - Refresh after a core reset alone, REFPB just before the reset
     - every bank keeps tRFCpb, every VBA refreshed before admission
     - 2 resets, intervals checked by the device model, sweep before the first client command
     - ``make test-top`` (refresh_core_reset)
   * - Refresh never postponed past its cap
     - proved
     - unbounded proof (abc pdr) at small sizes, with the offer spacing and the refreshing window of the counters loaded a cycle after the grant exact for tRREFD 1 to 3 and tRFCpb 1 to 7 tCK; with the registered enable and counter events, 181 s wall and 59 s process run alone
     - ``make formal`` (fv_refresh)
   * - Training, every bit centered
     - within one tap of the model's true eye center, 20 seeds
     - on the PHY model with probe-tap sets and shadowed main taps: worst 0.99 taps for read and for write eyes; 20 of 20 seeds pass
     - ``make test-top`` (train_center)
   * - Training time
     - bounded and stated (160,000 cycles)
     - 140,976 cycles (seed 1), 139,633 before training wrote P to both banks; 151,449 to 151,658 in the unit testbench, whose maintenance reads now return out of order with up to 12 cycles of extra latency
     - ``make test-top`` (train_center), ``make test-unit`` (maint)
   * - Drift tracking at one tap per 10 us under client traffic
     - within two taps, zero data errors, at most 1% of each pseudo-channel's data cycles (bursts, forced turnarounds and commit cycles), every edge probed at least every 6 us (3,198 cycles)
     - top level, random client traffic on all ports, 21.2 taps of drift over 210 us: worst 1.65 taps (read and write), 0 client data errors, 0.435% in bursts and 0.544% with turnarounds and commits on PC0 (PC1 0.424% and 0.512%), longest probe interval 3,126 cycles; every commit outside the data windows; unit testbench: worst 1 tap, 0 errors, 0.432% in bursts, maintenance reads returned out of order
     - ``make test-top`` (train_drift), ``make test-unit`` (maint)
   * - Write-eye drift tracked by write probes, a write probe's pass taken from its read-back
     - within two taps, zero errors, at most 1%
     - 12.3 taps of write drift: worst 1.62 taps, 0 errors, 0.712% with turnarounds and commits on PC0 (0.602% PC1)
     - ``make test-top`` (train_drift_write)
   * - Drift commit among client read data on the byte
     - every commit in a data cycle with no burst of its pseudo-channel
     - PC0 read stream: 12 commits, all between client bursts, 0 on a data window, 0.896% with turnarounds and commits (PC1 0.893%), lag from a round's last probe result to its commit at most 227 cycles
     - ``make test-top`` (train_drift_collide)
   * - Drift under pure read, pure write and turning client streams on both pseudo-channels, 0.1 taps per us on every eye for 120 us
     - within two taps, zero errors, at most 1% of each pseudo-channel, probe interval at most 3,198 cycles, every commit outside the data windows
     - seed 1, worst pseudo-channel: read stream 0.937%, worst 1.60 taps, interval 2,942; turning stream 0.549%, worst 1.67 taps, interval 3,073; write stream 0.934%, worst 1.61 taps, interval 3,042; 0 errors and 0 commits on a data window in all three. With the probe accesses of a round on one bank and the read-backs requested with the probe reads, the same runs on the design before gave 0.919%, 0.530% and 1.155% (write stream missed)
     - ``make test-top`` (train_drift_read_stream, train_drift_turn_stream, train_drift_write_stream)
   * - Data cycles that a drift round takes from four ports reading 4 KB blocks as 64-byte reads through consecutive rows of one VBA each, two ports per pseudo-channel, eyes still
     - at most 1% of each pseudo-channel at the reset DRIFT_PERIOD (28 data cycles a round), and within the charge of a round (27 at the reset timings)
     - R beats of two pairs of 49,884-cycle windows with DRIFT_PERIOD 0 and 1,400, the difference over the rounds counted at the PHY. VBAs 2 and 5 on both pseudo-channels: 23.6 data cycles a round (0.842%). Random VBAs, seed 2 (4 and 5 on PC0, 7 and 1 on PC1): 26.0 (0.928%), passes; it was 33.1 (1.183%) before the maintenance reservation of four entries and the probe pattern placed in the write buffer ahead of the probe writes
     - ``make test-top`` (train_drift_read_loss, train_drift_read_loss_random)
   * - The same measure with the ports on fixed VBAs per pseudo-channel in train_budget_column_stream (seed 418) and on random VBAs in train_budget_column_random (seeds 419 and 420)
     - at most 1% of each pseudo-channel at the reset DRIFT_PERIOD, within the charge of 27
     - 14.5 and 23.4 data cycles a round on PC0 and PC1 (seed 418); 21.4 and 21.8 (seed 420); 17.5 on PC0 and 36.5 (1.305%) on PC1 with client streams on VBAs 7 and 5 (seed 419), missed (known issue), 50.1 before the maintenance reservation of four entries
     - ``make test-top`` (train_budget_column_stream, train_budget_column_random)
   * - Data cycles of a drift round with client column streams (4 KB blocks as 64-byte reads, consecutive rows below 16,000) on VBA 7 of PC0 (port 0) and PC1 (port 1) and on random other VBAs (ports 2 and 3), windows of twelve refresh intervals with DRIFT_PERIOD 0 and 1,400
     - at most 1% of each pseudo-channel at the reset DRIFT_PERIOD (28 data cycles a round), within the charge of 27
     - 39.0 and 35.0 (seed 432), 37.6 and 30.6 (seed 433), 37.3 and 30.6 (seed 434) data cycles a round on PC0 and PC1, 1.09% to 1.39%, missed (known issue); 36.1 to 44.8 before the maintenance reservation of four entries
     - ``make test-top`` (train_drift_vba7_stream)
   * - Core reset in the middle of a drift round, then retraining and tracking
     - round abandoned with its results, no shadow committed by the tracker that the new rounds did not call for, checks as train_drift
     - seeds 1 and 2 (resets 96 and 39 cycles after a PC0 probe burst, one in the update phase): 0 errors, every main-tap change after retraining as the rounds call for, worst 1.64 taps, 0.607% and 0.609%
     - ``make test-top`` (train_reset_mid_round, train_reset_drift)
   * - First drift rounds after DRIFT_PERIOD is written from 0 to 2,000 after training, no client traffic
     - PC0 first due in the cycle the tracker is enabled, PC1 half a period later
     - PC1's first round 1,000 cycles after PC0's (seed 415)
     - ``make test-top`` (train_drift_first)
   * - Drift at three times the required rate
     - no data errors
     - 0 client data errors, worst 2.22 taps
     - ``make test-top`` (train_drift_fast)
   * - Drift commits only in idle data cycles, one tap per round
     - proved
     - unbounded proof (abc pdr) at one bit per pseudo-channel, a commit lead of 5 cycles and latencies up to 7 tCK: 417 s wall, 412 s process time, run alone; a copy without the read hold of the commit cycle caught at step 36 (F9, BMC depth 48); both cover points of fv_drift_cover reached (commits on PC0 and PC1 at steps 36 and 39). A run at a lead of 8 and latencies up to 12 found a counterexample first (a write granted in the cycle of the choice reached the data cycle, because the hold started a cycle late), fixed by computing the hold in the cycle of the choice; the rerun at that size was stopped undecided at its 720 s limit
     - ``make formal`` (fv_drift), ``make formal-faults``
   * - Top-level tests
     - all pass
     - 176 runs of 102 tests in the ``.ci/run`` on commit 6386b83 on a clean clone with an empty HOME (instrumented): 163 pass, 11 runs of 6 listed tests fail as listed (shares_8422_mix_random, shares_8422_mix_spread two seeds, shares_8422_rows_spread seed 421, row_overdue_claims three seeds, train_budget_column_random seed 419, train_drift_vba7_stream three seeds), and 2 runs of listed tests pass (shares_8422_rows_spread seed 416, train_budget_column_random seed 420) (shares_8422_rows_spread seed 416, train_budget_column_random seed 420, and shares_8422_mix, which left the list after this run)
     - ``make test``
   * - Unit testbenches
     - all pass
     - 260 of 262 runs over nine unit testbenches in the ``.ci/run`` on commit 6386b83; col_sched maint_round (seeds 33 and 34) fails as listed in dv/unit/col_sched/known_fail.txt
     - ``make test-unit``
   * - Planted faults (52 rows, deliberate test bugs applied to copies, in every unit whose tests pass)
     - every one caught, at most two waived
     - 50 killed, M37 proved equivalent by its k-induction miter (dv/mutants/equiv.sh) and M56 waived with its reason (dv/mutants/waivers.txt), in the last ``.ci/run`` (commit 6386b83). M02, M03, M04, M10, M11 and M30 follow their lines in cou_axi_port_split, _rd, _fifo and _wr, which moved with the registered burst table and head flags, with their text unchanged
     - ``make mutants-ci``
   * - SymbiYosys proofs
     - all proved, each decided within CI time
     - 16 of 16 in the last ``.ci/run`` (commit 6386b83, three jobs, 720 s limit per proof), 646 s in all with four layouts and a whole-design synthesis running beside it. The longest proof is fv_drift (485 s), then fv_qos (161 s) and fv_axi_rd_order (144 s)
     - ``make formal``
   * - Line and branch coverage of rtl/ over the unit and top-level tests
     - at least 90% of each, every cover point hit or listed
     - 5,171 of 5,204 lines (99.4%) and 1,684 of 1,716 branches (98.1%) in the ``.ci/run`` on commit 6386b83. Every cover point is hit except those listed in dv/cov/gaps.txt with their reasons (Known issues, Coverage gaps)
     - ``make coverage``
   * - CI time
     - aim of half an hour, at most 120 minutes
     - 86.9 minutes for the last ``.ci/run`` (commit 6386b83) on a clean clone with an empty HOME, on 8 cores with four unit layouts and a whole-design synthesis running beside it: lint 42 s, elab 71 s, formal 647 s, mutants-ci 1,705 s, test (instrumented) 5,196 s, coverage 15 s. The run before, on commit 1319d0c with a whole-design synthesis beside it, took 47.5 minutes, and one on commit 1bac651 with no other build 36.9 minutes
     - ``make ci``
   * - Whole-design synthesis, ASAP7, hierarchical
     - finishes
     - tenth run, on commit 6386b83 (the registered legality table, the registered drift hold, the burst table and head flags of cou_axi_port a cycle after the grant, the registered request of cou_regs and the maintenance port's ready without the grant): 1,076,658 cells, 132,725 flops, 140,129.5 um2 of standard cells and 138 RAM macros (37,150.4 um2); Yosys 48 min and OpenSTA 23 min for cou_hbmc (``syn/synth.sh BUILD cou_hbmc``, beside the ``.ci/run`` of this release and four layouts). Ninth run, on commit 1319d0c (reads of one ID admitted in AR order across the pseudo-channels again, the row entry class, the maintenance reservation of four entries and the probe pattern placed ahead of the probe writes): 1,039,425 cells, 132,215 flops, 136,402.8 um2 of standard cells and 138 RAM macros (37,150.4 um2); Yosys about 43 min and OpenSTA about 15 min for cou_hbmc (``syn/synth.sh BUILD cou_hbmc cou_hbmc_cmd``, with the ``.ci/run`` of this release running beside it). Eighth run, on commit 497e23a (the return-space flags prepared for every grant outcome, the read release decided at the port with the input register kept, the drift round on both banks of VBA 7, reads of one ID admitted in either order across the pseudo-channels, and the read-back hold of a drift round ended at four results; a run on commit 28c1c4c, before that last change, gave the same figures within 0.1 ps): 1,047,452 cells, 131,963 flops, 137,171.6 um2 of standard cells and 138 RAM macros (37,150.4 um2); Yosys about 35 min and OpenSTA about 15 min for cou_hbmc (``syn/synth.sh BUILD cou_hbmc cou_hbmc_cmd``, the two whole-design tops of make synth, with one layout and the top-level suite running beside it). Seventh run, on commit dd22ec0 (the mended row start, background admission, reservations, APB bridge and first drift round, with the APB clock at 533 MHz, before the read data input register of cou_rdpath and the refill hold): 1,031,266 cells, 130,885 flops, 135,328.5 um2 of standard cells and 138 RAM macros (37,150.4 um2); the whole make synth of ten tops took 3 h 14 min beside three other builds, with the machine loaded up to three times over. Fifth run, on the RTL with the admission and row choice rules, return space at read start, the grouped drift rounds and the registered PHY control port, before the registered admission grant: 1,024,460 cells, 128,605 flops, 134,028.4 um2 of standard cells and 138 RAM macros (37,150.4 um2); Yosys 32 min and OpenSTA about 20 min beside four other jobs. Fourth run, on the RTL before: 900,765 cells, 122,216 flops, 120,371.2 um2. Per-unit figures in doc/architecture.rst
     - ``make synth`` (top cou_hbmc)
   * - Setup timing at 533 MHz, ASAP7 WC, before placement
     - no negative slack
     - tenth run (commit 6386b83): register to register -194.7 ps on 409 endpoints, from the admission grant register of cou_qos_arb through the row generator's offer, the pick of cou_cmd_arb and the tracker's next state to the legality table of cou_timing; by unit, cou_timing -194.7 ps, cou_row_gen -186.6 ps (rfc_left_r of cou_refresh to o_vba_state), cou_axi_port -43.7 ps (rsv_ok_r), every other unit positive (cou_col_sched +12.0 ps, cou_maint +151.8 ps); input to register +127.7 ps, register to output +577.6 ps, from i_rst_n -866.4 ps on 52,947 endpoints before placement (not judged). Ninth run (commit 1319d0c): register to register -243.0 ps on 1,131 endpoints, from a request queue head of port 2 (g_queue[0].u_fifo.o_head) through the admission grant and the maintenance port's ready to the drain register of cou_train; by unit, cou_axi_port -91.2 ps (the burst table's slot fields), cou_row_gen -147.6 ps (o_col_cmd), cou_timing -119.1 ps (the bus turn state) and cou_col_sched -33.5 ps; input to register +152.1 ps, register to output +577.6 ps; from i_rst_n -968.2 ps on 63,024 endpoints before placement. Eighth run (commit 497e23a): register to register -232.7 ps on 2,155 endpoints, from the request queue heads of one port (g_queue[0].u_fifo.o_head) through the admission grant and the maintenance port's ready to the drain and state registers of cou_train; by unit, cou_maint -232.7 ps, cou_row_gen -163.3 ps, cou_axi_port -151.9 ps (the same heads through the grant to the burst table's slot fields, tbl_slot_r of cou_axi_port_rd), cou_timing -134.8 ps and cou_col_sched -35.0 ps, every other unit positive; the return-space flags of cou_axi_port_rsv no longer end a failing path; input to register +152.1 ps; register to output +577.6 ps; reset paths -909.0 ps on 60,804 endpoints (unbuffered before placement, not judged). The command-path run (top cou_hbmc_cmd) on the same commit has register to register +209.1 ps, input to register +667.6 ps, register to output +704.0 ps and i_prst_n to o_apb_pready -139.9 ps. Seventh run (commit dd22ec0): register to register -300.1 ps on 1,852 endpoints, from the request queue heads of one port (g_queue[0].u_fifo.o_head) through the admission grant to the return-space flags (col_fits_r, row_fits_r, park_ok_r) of cou_axi_port_rsv in every port; by unit, cou_axi_port -300.1 ps, cou_maint -187.7 ps, cou_row_gen -163.3 ps, cou_timing -134.8 ps and cou_col_sched -33.5 ps, every other unit positive; input to register +152.1 ps; register to output +577.6 ps; reset paths -876.3 ps on 54,502 endpoints (i_rst_n to o_axi_arready, unbuffered before placement and not judged). The command-path run (top cou_hbmc_cmd) on the same commit has register to register +249.9 ps, input to register +667.6 ps, register to output +704.0 ps and i_prst_n to o_apb_pready -139.9 ps. The unit run of cou_axi_port stopped at the 3,600 s limit of syn/synth.sh during its timing and gave no figure, a failed run. Fifth run: register to register -633.2 ps on 3,915 endpoints, from a flop of cou_axi_port through the port's gated request valid (1,068 ps) and the exclusion and grant of cou_qos_arb (745 ps) to the grant's consumers (return reservation, burst counters, slot table, maintenance ports, deficits, drift credit) and a second family from cou_refresh rfc_left_r to the row queue's credit (-153.6 ps, 76 endpoints); input to register +184.4 ps; register to output +571.7 ps (the PHY control port is registered); no input-to-output path. Fourth run: register to register -255.2 ps on 906 endpoints, register to output -712.4 ps. Best register-to-register figure -46.5 ps, on an earlier RTL
     - ``make synth`` (top cou_hbmc)
   * - Setup timing of the command path at 533 MHz, ASAP7 WC, before placement, with the large units as black boxes
     - no negative slack
     - ninth run (commit 1319d0c): register to register +245.1 ps, 0 failing (the row queue's VBA to its round credit); input to register +667.6 ps; register to output +704.0 ps; i_prst_n to o_apb_pready -139.9 ps. Eighth run (commit 497e23a): register to register +209.1 ps, 0 failing (cou_refresh rfc_left_r to the row queue's round credit); input to register +667.6 ps; register to output +704.0 ps; i_prst_n to o_apb_pready -139.9 ps on 1 endpoint (known issue). Earlier run: register to register +301.6 ps, 0 failing (worst in the drift rounds; cou_refresh +472.0 ps, cou_timing +338.8 ps, cou_cmd_arb +837.0 ps); input to register +4,688.4 ps; register to output -595.8 ps on 9 endpoints (the drift chain to the PHY control port, not registered in this release); 170,323 cells. Run on the RTL with the refresh and timing counters loaded a cycle after the grant
     - ``make synth`` (top cou_hbmc_cmd)
   * - Timing tracker after the split into three modules, unit run
     - no negative slack (input to output not judged in a unit)
     - 26,901 cells; register to register +942.1 ps, input to register +140.0 ps, register to output +179.2 ps, input to output -460.6 ps on 12 endpoints (the exact check)
     - ``make synth`` step (top cou_timing)
   * - Timing proofs on the split tracker
     - proved
     - fv_timing by k-induction 12 at intervals up to 4 tCK (323 s wall, 111 s process) and fv_timing_rtp (314 s wall, 107 s process), three proofs at a time on a loaded machine
     - ``make formal`` (fv_timing, fv_timing_rtp)
   * - Layout of every unit of make pnr, ASAP7, 533 MHz, four units at reduced sizes
     - every net routed, no router DRC violation, no negative setup or hold slack at WC and BC
     - Runs of syn/pnr.sh, two cores per unit; doc/architecture.rst (Layout, Routed units) gives every figure and the commit of each. Pass: cou_maint_port (6386b83, 5,143 cells, setup +87.9 ps WC, hold +13.5 ps WC and +22.4 ps BC), cou_regs (6386b83, 10,639 cells, setup +248.5 ps WC, hold +24.6 ps WC and +23.3 ps BC), cou_phy_if (98782f6, 3,294 cells at 25% utilization, setup +633.2 ps WC, hold +9.5 ps WC and +18.9 ps BC), cou_addr_map (98782f6, setup +51.7 ps WC, hold +31.5 ps BC), and from earlier runs on RTL unchanged since, cou_refresh (setup +152.3 ps WC, hold +9.4 ps WC) and cou_rdpath (the check with its routed tree figure, hold +0.6 ps WC). Fail on setup with every net routed, 0 DRC violations and hold met at both corners: cou_apb_cdc -84.8 ps WC (6386b83, i_prst_n to o_pready, required by the specification), cou_cmd_arb -210.8 ps WC (6386b83, i_col_work to o_mrs_grant), cou_row_gen -347.2 ps WC (6386b83, i_adm to the row queue's credit), cou_train_store at reduced size -659.0 ps WC (98782f6, its lookup from input to output), and on 98782f6, changed since and not laid out again, cou_drift -567.5 ps WC and cou_qos_deficit -321.4 ps WC; cou_timing's last finished layout (848ffcd, -481.2 ps WC) is of the RTL before the registered legality table. No result: cou_wbuf (stopped in clock tree synthesis at the hold-buffer limit, then on congestion in global routing), cou_rdpath laid out again (stopped by the kernel for want of memory at 10.8 GB), cou_col_sched at reduced size (stopped unfinished in global placement) and cou_timing on 6386b83 (still in detailed routing after 50 minutes when the runs closed). Not run: cou_axi_port and cou_maint at reduced sizes, cou_qos and cou_train. The earlier layouts on older RTL gave cou_cmd_arb -535.9 ps WC (i_hold_wr to o_issued), cou_apb_cdc -95.1 ps WC (i_rst_n to o_reg_req) and cou_regs -127.4 ps WC (i_reg_req to o_res_req)
     - ``make pnr``
   * - Read path unit synthesis, ASAP7 WC, 533 MHz, before placement
     - no negative slack (input to output not judged in a unit)
     - 24,175 cells, 5,576 flops, 10 register-file macros, 6,154.5 um2; register to register +706.6 ps (to lane_count_r), input to register +295.3 ps (i_phy_rdata_valid through the release to a lane's queue registers), register to output +631.2 ps (tag_count_r to o_rd_inflight), no path from an input to an output. Replaces 23,387 cells, 5,567 flops, 6,068.2 um2 and +761.7, +301.1 and +678.7 ps of the RTL that released a burst from the registered valids (commit 62a733a, run the same way)
     - ``make synth`` step (top cou_rdpath)
   * - Routed netlist from X through reset, Icarus
     - every control output known
     - this release (routed on commit 6386b83, ``make netlist-reset NETLIST_UNIT=<unit>``): cou_regs passes, 20 outputs known on each of 64 cycles; cou_maint_port fails, o_ret_pass and o_ret_result unknown on all 64 cycles (128 samples), payload read only with o_ret_valid; cou_apb_cdc fails as before (192 samples). Earlier releases: cou_refresh with the registered enable: 9 outputs known on each of 64 cycles after a 16-cycle reset. cou_apb_cdc (NETLIST_UNIT=cou_apb_cdc, routed netlist of commit 26dc2d8): fails, o_reg_addr, o_reg_wdata and o_reg_write are unknown on all 64 cycles (192 samples), the payload registers that are not reset and are read only with o_reg_req; o_reg_req, o_pready, o_pslverr and o_prdata are known. The check takes every output as a control output. The synthesized netlist of commit dd22ec0 gave the same three outputs. cou_cmd_arb and cou_regs (routed on commit 63b1b81 and 66f5a58): 21 and 20 outputs known on each of 64 cycles. cou_rdpath (routed on commit dc8f5a7): fails, cannot run, because Icarus has no model of the fakeregfile_64x64 macros that its routed netlist instantiates and the repository holds none
     - ``make netlist-reset``
   * - Top-level test with a routed netlist
     - passes with data checked
     - cou_refresh netlist in both pseudo-channels: smoke seed 1 passes, 4 R beats checked, 0 errors, 16 REFPB from the netlist. cou_apb_cdc netlist (NETLIST_UNIT=cou_apb_cdc, routed on commit 26dc2d8, run on commit 04c7eeb): smoke seed 1 passes, 4 R beats checked, 0 errors, after the script was given the coverage monitor file list that the tests now read (without it the build stopped on u_cov_col_queues). cou_refresh netlist of the run on the constraints of commit 63b1b81: smoke seed 1 passes, 4 R beats checked, 0 errors. cou_cmd_arb: fails, the build stops because cou_hbmc_pc sets NUM_COL_CHK and NUM_ROW_CHK on the instance and the netlist has no parameters (the values equal the defaults the unit was laid out with, but the script does not waive the error)
     - ``make netlist-top``
   * - Column scheduler size
     - reduce
     - 181,472 to 140,504 cells, 21,292 to 13,596 flops, 23,503.8 to 18,233.6 um2 per instance, register to register +140.3 ps
     - ``make synth`` (top cou_col_sched)
   * - Murphi ordering models
     - no error, every cover point reached
     - admission with reads and writes of two IDs, return reservation with the column-read bypass and promotion, parked rows, the row choice order, a row's choice, return and start as separate steps, the block order of a 4 KB block, VBA ownership, the aged-row token, a stalled R channel and training: 252,093 states in 226 s, and 205,796 states in 197 s with three RD_row entries and the choice and start in one step, two verifier threads, no error, liveness proved, every cover point reached, all sixteen admission variants stop on their counterexamples (``MURPHI_THREADS=2 dv/murphi/run.sh build/murphi admission``); column scheduler, from the earlier ``MURPHI_THREADS=1 make model``: unchanged, 2,020,001 states in 72 s, and that run failed because the variant col_sched_no_withdraw_stale gave no result within its 300 s limit
     - ``make model``

Share measurements
==================

The share tests hold the ports backlogged at fixed weights and count the
share of a port as its R beats over the R beats of all ports (or of the
ports in the test's set) in a window. Every read of these tests moves whole
64-byte beats and none of them writes, so one R beat stands for one data
cycle of the port. A RD_row below is a 4 KB aligned read with ARLEN 63,
ARSIZE 6, INCR and ARUSER 1, and a column burst is an INCR read of 64-byte
beats with ARUSER 0. RREADY is always high unless a port is named. The
testbench presents AR only while a port has fewer than 32 reads outstanding
(the handshake taken and RLAST not yet seen), unless a test raises that
limit.

Test inputs
-----------

The table below gives the input of each share test as the test makes it.
In the runs of the listed seeds the first window starts at cycle 5,641,
except in shares_8422 (cycle 5,833) and in the two-window tests
weight_rewrite_rows, weight_rewrite_rows_mixed_id and weight_lower_rows.

.. list-table:: Inputs of the share tests
   :header-rows: 1
   :widths: 16 24 26 18 16

   * - Test
     - Weights and bursts
     - Blocks and IDs
     - Bursts kept per port
     - Window and check
   * - shares_8422
     - 8/4/2/2; column bursts of 8 beats (ARLEN 7)
     - a random VBA, one of two rows of the port and a random 512-byte eighth of the 4 KB block; the pseudo-channel with fewer beats pending, random on a tie; IDs 0 to 7 in turn
     - 40 unfinished, at most 32 outstanding
     - every 100,000-cycle window on a 10,000-cycle step over 200,000 cycles after 5,000 (11 windows); each share within 5% of its weight share
   * - shares_8422_rows
     - 8/4/2/2; RD_row only
     - consecutive 4 KB blocks of two rows of the port: block n on pseudo-channel n mod 2 and VBA (n / 2) mod 8, so the stream alternates the pseudo-channels and walks the VBAs over 32 blocks; IDs 0 to 7 in turn, block n with ID n mod 8, so the even IDs stay on PC0 and the odd ones on PC1
     - 40 unfinished, at most 32 outstanding
     - as shares_8422
   * - shares_8422_mix
     - 8/4/2/2; each burst a RD_row with probability one half, otherwise a column burst of 8 beats in a random 512-byte eighth of the block, so about 8 of 9 beats are in rows
     - as shares_8422_rows
     - 40 unfinished, at most 32 outstanding
     - as shares_8422
   * - rready_stall_rows
     - 8/4/2/2; RD_row only
     - as shares_8422_rows
     - ports 0 to 2 40 unfinished, at most 32 outstanding; port 3 16 unfinished with RREADY held low
     - every 100,000-cycle window on a 10,000-cycle step over 150,000 cycles after 5,000 (6 windows); shares among ports 0 to 2 within 5% of the capped target shares 0.500/0.333/0.167
   * - weight_rewrite_rows
     - 1/1/1/1, then QOS_WEIGHT2 written to 8 with rows of port 2 outstanding; RD_row only
     - as shares_8422_rows
     - 16 unfinished
     - 20,000 cycles after 3,000 and 20,000 cycles after the write; the share of port 2 rises
   * - weight_rewrite_rows_mixed_id
     - 1/1/1/1, then QOS_WEIGHT1 written to 8; ports 0, 2 and 3 RD_row only; port 1 alternates a RD_row and a one-beat read (ARLEN 0)
     - ports 0, 2 and 3 as shares_8422_rows; port 1 rows on consecutive blocks and reads to a random pseudo-channel, VBA, bank, row and column, all with ID 5
     - ports 0, 2 and 3 16 unfinished, port 1 8
     - 20,000 cycles after 3,000 and 20,000 cycles after the write; the share of port 1 rises and the summed distance to the capped target shares 0.167/0.500/0.167/0.167 falls
   * - shares_8422_rows_random
     - 8/4/2/2; RD_row only
     - a random pseudo-channel, VBA and one of four rows of the port; IDs random in 0 to 3
     - eight waiting on AR beyond those accepted, up to 64 outstanding, so the port refuses AR
     - one 100,000-cycle window after 5,000; each share within 5% of its weight share
   * - shares_8422_rows_one_id
     - 8/4/2/2; RD_row only
     - pseudo-channels alternating, a random VBA and row; the ID of each port is its number
     - as shares_8422_rows_random
     - as shares_8422_rows_random
   * - shares_8422_mix_random
     - 8/4/2/2; a RD_row then eight column bursts of 8 beats, so half of the beats are in rows
     - every burst to a random pseudo-channel, VBA and row, a column burst in a random 512-byte eighth of its block; IDs random in 0 to 3
     - as shares_8422_rows_random
     - as shares_8422_rows_random
   * - weight_lower_rows
     - 2/W/2/2 with W of port 1 8 then 3 (seed 409), 8 then 2 (410) and 1 then 0 (411), lowered and raised eight times 300 to 500 cycles apart between the windows; RD_row only
     - a random pseudo-channel, VBA and one of four rows; IDs random in 0 to 3
     - 4 unfinished, so AR is not kept busy
     - 20,000 cycles after 3,000 at the higher weight and 20,000 at the lower; the share of port 1 falls and comes closer to its new target share

Share figures
-------------

The table below gives the figures of the ``.ci/run`` of this release on a
clean clone, with the seeds of dv/tests/top_tests.txt. A share is given to
four places as the test prints it, and a relative error is worked from those
printed shares. The traffic of shares_8422_rows and rready_stall_rows
depends on no random number, so their seed changes only the random initial
state.

.. list-table:: Share figures
   :header-rows: 1
   :widths: 18 16 50 16

   * - Test
     - Target
     - Measured
     - Make target
   * - shares_8422, seed 1
     - each within 5% of its weight share
     - window 0: 0.4989/0.2496/0.1263/0.1252 at 1.983 beats per cycle; port 0 0.4984 to 0.4998 over 11 windows, worst relative error 2.48% (port 2, 0.1281); 1.981 to 1.984 beats per cycle
     - ``make test-top`` (shares_8422)
   * - shares_8422_col_spread, seeds 430 and 431
     - each within 5% of its weight share
     - 0.4864/0.2567/0.1292/0.1277 at 1.854 and 0.4854/0.2569/0.1291/0.1285 at 1.837 beats per cycle, worst relative error 3.36% (port 2, seed 430). With reads of one ID admitted in either order across the pseudo-channels, port 2 got 0.1405 and 0.1385
     - ``make test-top`` (shares_8422_col_spread)
   * - shares_8422_rows, seed 212
     - each within 5% of its weight share
     - window 0: 0.4996/0.2504/0.1249/0.1251 at 1.999 beats per cycle; port 0 0.4996 to 0.5000 over 11 windows, worst relative error 0.48%. Before the row entry class: port 0 0.4857 to 0.4893, worst 3.04%
     - ``make test-top`` (shares_8422_rows)
   * - shares_8422_mix, seed 213
     - each within 5% of its weight share
     - window 0: 0.4890/0.2578/0.1247/0.1285 at 1.946 beats per cycle; port 0 0.4868 to 0.4904 over 11 windows, worst relative error 4.88% (port 2, 0.1311, window 10); 1.943 to 1.949 beats per cycle. Before the row entry class and the maintenance reservation of four entries: port 0 0.4435 to 0.4476, missed. The row entry class without the new reservation gave port 2 0.1280 to 0.1316, over its limit in one window
     - ``make test-top`` (shares_8422_mix)
   * - rready_stall_rows, seed 251
     - within 5% of 0.500/0.333/0.167 among ports 0 to 2
     - window 0: 0.5010/0.3332/0.1659, worst relative error 0.48% over 6 windows; data bus 99.81% busy
     - ``make test-top`` (rready_stall_rows)
   * - weight_rewrite_rows, seed 214
     - the share of port 2 rises
     - 0.2502 at weight 1 and 0.5012 at weight 8 (capped target share 0.500), at 1.996 and 1.995 beats per cycle
     - ``make test-top`` (weight_rewrite_rows)
   * - weight_rewrite_rows_mixed_id, seeds 252 and 253
     - the share of port 1 rises
     - 0.2483 to 0.3987 and 0.2518 to 0.3893 against 0.500, at 1.934 and 1.949 beats per cycle; 822 bursts of the ID each, none unfinished
     - ``make test-top`` (weight_rewrite_rows_mixed_id)
   * - shares_8422_rows_random, seed 412
     - each within 5% of its weight share
     - 0.4937/0.2513/0.1283/0.1267 at 1.856 beats per cycle, worst relative error 2.64% (port 2). Before the row entry class: 0.4462/0.2764/0.1369/0.1404, missed
     - ``make test-top`` (shares_8422_rows_random)
   * - shares_8422_rows_one_id, seed 413
     - each within 5% of its weight share
     - 0.4993/0.2504/0.1252/0.1251 at 1.994 beats per cycle, worst relative error 0.16%
     - ``make test-top`` (shares_8422_rows_one_id)
   * - shares_8422_rows_spread, seeds 416 and 421
     - each within 5% of its weight share
     - 0.4893/0.2515/0.1296/0.1296 at 1.901 beats per cycle (seed 416, passes); 0.4767/0.2502/0.1330/0.1401 at 1.903 (seed 421), port 3 12.1% above its share, missed (known issue). Before the row entry class: 0.4508 and 0.4474 for port 0
     - ``make test-top`` (shares_8422_rows_spread)
   * - shares_8422_mix_random, seed 414
     - each within 5% of its weight share
     - 0.2776/0.2557/0.2329/0.2337 at 1.770 beats per cycle; missed (known issue)
     - ``make test-top`` (shares_8422_mix_random)
   * - shares_8422_mix_spread, seeds 417 and 422
     - each within 5% of its weight share
     - 0.2835/0.2582/0.2263/0.2321 at 1.777 and 0.2757/0.2656/0.2311/0.2276 at 1.802 beats per cycle; missed (known issue)
     - ``make test-top`` (shares_8422_mix_spread)
   * - weight_lower_rows, seeds 409 to 411
     - the share of port 1 falls toward its new target share
     - 8 to 3: 0.4854 to 0.3480 (target shares 0.5000 and 0.3333) at 1.909 and 1.972 beats per cycle; 8 to 2: 0.4818 to 0.2864 (0.5000 and 0.2500); 1 to 0: 0.1446 to 0.0630 (0.1429 and 0)
     - ``make test-top`` (weight_lower_rows)

How a share is counted
----------------------

The specification, the tests and the unit model of the arbiter count a
share in different ways, as listed below. None of the differences changes a
verdict at the inputs above, since all of their reads move whole 64-byte
beats, but a test at other inputs could be judged differently.

* The interface specification takes a port's share of data cycles within
  every 100,000-cycle window, for ports that keep a request waiting at the
  queue head of each pseudo-channel that they use. The top-level tests count
  R beats at the ports, take windows on a 10,000-cycle step (or one window
  only), and judge a port backlogged when the testbench has a read waiting
  for AR. A narrow read would count one R beat against a whole data cycle,
  and a port whose reads are all admitted counts as backlogged.
* shares_8422, shares_8422_rows, shares_8422_mix and rready_stall_rows let
  each port have at most 32 reads outstanding, so their backlog waits in
  the testbench. In shares_8422_rows and shares_8422_mix the port never
  refused AR. The random tests raise the limit to 64, and the port then
  holds 34 reads and refuses AR (section Port-level trace of the row-share
  inputs).
* The unit testbench of the QoS arbiter counts the admitted cost at the
  arbiter (1 per column request, 64 per row request) against an uncapped
  weight share, while the specification and the top-level tests cap the
  share of a port that only reads at one half. The unit check at weights
  8/4/2/0 holds port 0 to 0.571, where the capped rule gives 0.500. The unit
  has no R channel, so the cap does not bound what it counts.
* The transaction-level model of the testbench (cou_ref_model) has no share
  rule, so no expected share comes from it. Every share target of the tests
  is worked from the weights by the rule of the specification.
* weight_rewrite (not a published share figure) gives port 2 15% writes and
  counts its share in R beats only.

Port-level trace of the row-share inputs
========================================

The testbench monitor cou_share_mon (dv/tb) follows every read burst at the
AXI ports, from its AR handshake to RLAST, and sees no net inside the
design. With ``+SHARE_MON=<cycle>`` it prints per port, over
``+SHARE_SPAN`` cycles (100,000 unless given) from that cycle, the R beats
by pseudo-channel and burst kind, the cycles with ARVALID high and ARREADY
low, the mean reads outstanding by kind and pseudo-channel, the cycles with
RVALID low while reads are outstanding, the mean wait from ARVALID to the
handshake by kind, from the handshake to the first R beat by kind and
pseudo-channel, and from the handshake to RLAST by kind. It is off by
default.

The table below gives the figures over window 0 (cycles 5,641 to 105,640)
of the two mixed inputs and, for comparison, the two row-only inputs, run
as ``build/top-<group>/obj/sim +TEST=<test> +verilator+seed+<seed>
+verilator+rand+reset+2 +SHARE_MON=5641`` on the binaries of ``make sim-top
TESTS=row`` and ``TESTS=ext``. The R beats that the monitor counts equal
those of the tests in all four runs. The waits are given in cycles.

.. list-table:: Read service per port at the AXI ports, window 0
   :header-rows: 1
   :widths: 22 30 12 12 12 12

   * - Test, seed
     - Figure
     - Port 0
     - Port 1
     - Port 2
     - Port 3
   * - shares_8422_rows, 212
     - share of R beats (1.992 beats per cycle)
     - 0.488
     - 0.256
     - 0.128
     - 0.128
   * -
     - reads outstanding, PC0 + PC1
     - 15.2 + 16.8
     - 16.7 + 15.3
     - 16.2 + 15.8
     - 16.2 + 15.8
   * -
     - cycles with AR refused
     - 0
     - 0
     - 0
     - 0
   * -
     - cycles with RVALID low, reads outstanding
     - 2.8%
     - 48.9%
     - 74.5%
     - 74.5%
   * -
     - handshake to first beat, row
     - 2,044
     - 3,949
     - 7,911
     - 7,917
   * -
     - the same, PC0 and PC1
     - 1,939 and 2,150
     - 4,131 and 3,767
     - 8,008 and 7,816
     - 7,995 and 7,840
   * - shares_8422_mix, 213
     - share of R beats (1.946 beats per cycle)
     - 0.443
     - 0.278
     - 0.139
     - 0.140
   * -
     - reads outstanding, PC0 + PC1 (of them column)
     - 19.1 + 12.8 (15.1)
     - 19.6 + 12.4 (14.1)
     - 14.0 + 18.0 (14.5)
     - 26.8 + 5.2 (14.0)
   * -
     - cycles with AR refused
     - 0
     - 0
     - 0
     - 0
   * -
     - cycles with RVALID low, reads outstanding
     - 13.8%
     - 45.9%
     - 73.0%
     - 72.8%
   * -
     - handshake to first beat, row and column
     - 1,350 and 1,231
     - 2,278 and 1,967
     - 4,512 and 3,827
     - 4,692 and 3,585
   * -
     - the same for rows, PC0 and PC1
     - 1,627 and 1,073
     - 2,747 and 1,802
     - 4,007 and 5,010
     - 7,388 and 1,789
   * -
     - the same for columns, PC0 and PC1
     - 1,474 and 983
     - 2,482 and 1,475
     - 3,177 and 4,413
     - 6,731 and 974
   * - shares_8422_rows_random, 412
     - share of R beats (1.883 beats per cycle)
     - 0.419
     - 0.289
     - 0.146
     - 0.145
   * -
     - reads outstanding, PC0 + PC1
     - 17.0 + 17.0
     - 16.4 + 17.6
     - 16.4 + 17.6
     - 17.0 + 17.0
   * -
     - cycles with AR refused (mean ARVALID to handshake)
     - 98.8% (80)
     - 99.1% (116)
     - 99.6% (232)
     - 99.6% (233)
   * -
     - cycles with RVALID low, reads outstanding
     - 21.0%
     - 45.5%
     - 72.5%
     - 72.6%
   * -
     - handshake to first beat, row
     - 2,694
     - 3,918
     - 7,847
     - 7,858
   * - shares_8422_mix_random, 414
     - share of R beats (1.762 beats per cycle)
     - 0.278
     - 0.261
     - 0.232
     - 0.228
   * -
     - reads outstanding, PC0 + PC1 (of them column)
     - 16.9 + 17.1 (29.7)
     - 16.9 + 17.1 (29.7)
     - 17.3 + 16.7 (29.7)
     - 17.3 + 16.7 (29.7)
   * -
     - cycles with AR refused (mean ARVALID to handshake)
     - 96.6% (28)
     - 96.8% (30)
     - 97.1% (34)
     - 97.2% (34)
   * -
     - cycles with RVALID low, reads outstanding
     - 51.0%
     - 53.9%
     - 59.1%
     - 59.8%
   * -
     - handshake to first beat, row and column
     - 1,055 and 956
     - 1,145 and 1,017
     - 1,284 and 1,146
     - 1,286 and 1,162

In all four inputs every port holds the same number of reads outstanding for
the whole window: 32 in shares_8422_rows and shares_8422_mix, where the
testbench stops presenting AR at its limit and the port never refuses one,
and 34 in the random inputs, where the port refuses AR in 97% to 99.6% of
the cycles. The R rate of a port is then its beats outstanding over their
time outstanding, so the weights reach the shares only through the waits
from the handshake to the data. In the passing row input these waits stand
at 1 : 1.93 : 3.87 : 3.87, close to the inverse of 8/4/2/2.

In shares_8422_mix the waits of row reads stand at 1 : 1.69 : 3.34 : 3.48.
About half of each port's 32 reads are 8-beat column bursts, so port 0 has
about 1,200 beats outstanding against 2,048 in the row input, and its R
channel is idle in 13.8% of the cycles with 32 reads outstanding (2.8% in
the row input). It receives 0.862 beats per cycle against the 0.973 that its
share would need at the measured data rate. Each stream alternates the
pseudo-channels and the beats of each port split evenly between them, but
the waits do not. Port 3 waits 7,388 cycles for the first beat of a row read
on PC0 and 1,789 on PC1, and keeps 26.8 of its 32 reads on PC0. Port 2 waits
longer on PC1, and port 0 waits 1,627 and 1,073 cycles. In the row input the
two pseudo-channels are within 11% of each other for every port. Each ID of
these streams stays on one pseudo-channel, so the rule that reads of one ID
are admitted in request order across both pseudo-channels never puts a read
behind one on the other pseudo-channel in either input.

A diagnostic run of shares_8422_mix as above with ``+SHARE_AR_LIMIT=64``
added, which lets the port rather than the testbench refuse AR, gave each
port 34 reads outstanding and port 0 0.4316 to 0.4456 over the 11 windows
(0.4340 in window 0), and shares_8422_rows gave the same R beats as with the
limit of 32. The testbench's limit is therefore not the cause of the miss,
and two more reads per port only lengthen the waits.

In shares_8422_rows_random the waits stand at 1 : 1.45 : 2.91 : 2.92 with 34
row reads per port, within 2% between the pseudo-channels, and port 0's R
channel is idle in 21.0% of the cycles.

In shares_8422_mix_random 29.7 of the 34 reads of each port are 8-beat
column bursts, so each port has about 510 beats outstanding. The waits of
the four ports are within a factor of 1.22 of each other and within 7%
between the pseudo-channels, every R channel is idle in more than half of
the cycles, and the shares come out near a quarter each at 1.762 beats per
cycle. With that many beats outstanding, port 0 would reach its share (0.881
beats per cycle) only at a time outstanding of about 580 cycles, against
about 1,000 measured.

The monitor shows where the time is spent only as the waits from the AR
handshake to the first beat and to RLAST. It does not show which unit holds
a read, so these figures say which waits the weights would have to set, not
why they are as measured.

Internal trace of the row-share inputs
======================================

The port-level monitor above cannot say which unit holds a read, so the
share inputs were also run with a probe module bound inside scratch builds
of the ext group. The probe is not part of the repository, and its figures
below are from those runs only. Over window 0 it counted, for each port and
pseudo-channel, the cycles in which the queue head was held and by which
class, the span of the return ring in use, and at every choice of the row
command generator whether port 0 had a row read waiting in the row queue
and whether that row could start.

.. list-table:: Internal trace of port 0, window 0
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - shares_8422_rows_spread, 416 and 421
     - shares_8422_mix_spread, 417
   * - R channel idle with reads outstanding
     - 17.3% and 16.1%
     - 52.2%
   * - Queue head held, PC0 and PC1
     - 55.5% and 46.9% (416)
     - 67.3% and 69.4%
   * - of which not for return space, return order or a parked row, so for
       an older read of the ID on the other pseudo-channel
     - 33.7% and 28.1% (416)
     - 32.4% and 37.6%
   * - Return ring span in use, of 128 slots
     - 87 to 97
     - 74 to 76
   * - Choices of the row generator at which port 0 was chosen, PC0
     - 642 of 1,474 (416)
     - 
   * - Choices at which port 0 had a row read that could start
     - 660 of 1,474, chosen in 642 (97%)
     - 
   * - Cycles in which port 0's queue head was a row read and port 0 had no
       row read in the row queue
     - 54.1% and 45.9% (416)
     - 
   * - Pieces of port 0's 32 read bursts not yet split, PC0 and PC1
     - 
     - 252 and 236 (86 and 79 of them free of the per-ID order)

In the row inputs port 0 was chosen whenever it had a row read that could
start, but its four RD_row entries on each pseudo-channel were mostly held
by the waiting rows of lighter ports, so its next row read waited at
admission. The row entry class of the Quality of service section of the
interface specification keeps free entries for the ports ahead in the row
round. A simulation form of it gave port 0 0.487 (416), 0.480 (421), 0.482
(412) and 0.499 (413), and the RTL form, with the hold limited to 128
cycles, gives the figures of the Share figures table.

In the mixed inputs port 0 holds only about 9 entries of each read queue.
Its heads are held at the port for the per-ID order, for return order and
for return space, and most of its 32 bursts wait behind an older burst of
their ID. Two more forms were measured in the same scratch builds and not
adopted: letting bursts of other IDs pass a burst held by the per-ID order
in the splitter gave port 0 0.3115 (417) and 0.4549 (416), and with the row
entry class as well 0.2724 to 0.2980 (417) and 0.4854 (421), while the
64-byte shares then drifted (port 2 up to 9% above its share in
shares_8422_col_spread); counting heads held by the per-ID order as needing
a row entry, or ranking the ports by weight alone, starved port 3 (0.0496
to 0.0782 in the row inputs). No form tried brought port 0 near 0.475 in the
mixed inputs.


Known issues
============

Each entry below is a missed target, a failing test, a feature limit or a
weakness found by review, with its reason and the figures behind it. The
README lists each in one line.

.. list-table:: Known issues
   :header-rows: 1
   :widths: 22 14 64

   * - Item
     - Kind
     - Reason or figure
   * - Shares at 8/4/2/2 with one RD_row per eight 8-beat reads to random blocks (shares_8422_mix_random, shares_8422_mix_spread), and RD_row over the whole row space on seed 421 (shares_8422_rows_spread)
     - missed after five attempts
     - Port 0 (weight 8) gets 0.2776 (seed 414), 0.2835 and 0.2757 (seeds 417 and 422) against 0.500, and 0.4767 with RD_row alone on seed 421, where port 3 gets 0.1401, 12.1% above its share (section Share figures). The row-only inputs of seeds 412 and 416 and shares_8422_mix pass since the row entry class. The internal trace (section Internal trace of the row-share inputs) finds port 0's queue heads held in about two thirds of the cycles in the mixed inputs, for the per-ID order, return order and return space, with most of its 32 bursts waiting behind an older burst of their ID. Attempts on this target across releases: a refill hold after a row admission (kept), a RD_row admitted ahead and parked, reads of one ID admitted in either order across the pseudo-channels (withdrawn in this release, because the row shares did not move and the 64-byte shares drifted), a hold of the row choice for a port waiting on space (stopped on a_pick_live), three changes to the return order, the row entry class (kept), and bursts of other IDs passing a burst held by the per-ID order in the splitter (measured, not adopted)
   * - Drift round beside client column streams on VBA 7 (train_drift_vba7_stream, train_budget_column_random seed 419)
     - missed after three attempts
     - A round takes 30.6 to 39.0 data cycles (1.09% to 1.39% of DRIFT_PERIOD 2800) with client streams on VBA 7 of both pseudo-channels, and 36.5 (1.305%) on PC1 of seed 419, against 1% and its charge of 27. The maintenance row lies in the two banks of VBA 7, so the round closes the client row, opens the maintenance row and opens the client row again, and VBA 7 serves no client read for about 96 cycles a round; the cost goes above the charge when the other VBA's stream reaches its own row end in that time. The maintenance reservation of four entries and the probe pattern placed ahead of the probe writes brought train_drift_read_loss_random to 26.0 (it passes) and seed 419 from 50.1 to 36.5. Keeping the maintenance row open in the column scheduler through a round gave no measurable change and was removed, and requesting the read-backs without waiting for the probe-read results made the cost higher (41.3 to 42.4). 1% would need a DRIFT_PERIOD of about 3,900 cycles, above the 3,198 that the tracking figure allows
   * - Column scheduler unit test maint_round
     - failing test
     - The maintenance row is activated again in a bank when client misses wait there between the probe reads and the read-backs, though the queued probe writes hit it (4 activates in the two banks at seed 33, 3 at seed 34, against 2); the cause was not found. The test runs in the unit suite as a listed failure (dv/unit/col_sched/known_fail.txt)
   * - Row entry class
     - limit
     - A row read held by the class for ROW_KEEP_LIMIT (128) cycles can then wait for space without a bound. The QoS proofs cover the limit cut to 4 cycles, and the unit test of the limit (qos_arb/row_keep_limit) gives a weight-0 port round credit, which the row generator never does, so its seeds test one case
   * - Bus turn a cycle beyond tRTW and tWTR
     - limit
     - A command trace of one PC0 round under the read stream of train_drift_read_loss (a scratch test, not part of the repository's tests) shows the first probe write one cycle after tRTW allows it and the next client read one cycle after tWTR allows it. The charge of a round counts the cycle for each of its two turns. The late cycle arises in the column scheduler or the timing tracker, which the change did not touch, and client turns were not traced
   * - Drift at three times the rate (train_drift_fast)
     - limit
     - No data errors, but the taps trail the eye by up to 2.22 taps; the requirement's two taps are stated for one tap per 10 us
   * - QoS service bound with a requester in debt
     - limit
     - The bound N + (4D + 1) x ceil(B / A) for a waiter that starts with debt B is derived for deficit caps below 64 and checked by a_served_in_bound in cou_qos. fv_qos_any now proves it from any reachable state by k-induction at a reduced size (7-bit deficits, 2-bit weights and quantum, deficit cap 1), with each step of its derivation asserted; fv_qos checks it to BMC 30 from reset at the same reduced widths. The assertion counts waits only with the age cap at 0, so the top-level share and latency tests (cap 1024) do not reach it; the qos_arb unit test service_debt does
   * - make formal under load
     - limit
     - ``make formal`` passes in ``make ci`` (567 s), but a full run with three jobs at a load average of about 46 on 8 cores stopped fv_timing, fv_timing_rtp and fv_col_sched at the 720 s limit per proof, although each passes in at most 502 s when run three at a time at a load of 23 to 38
   * - Row exactly-once liveness
     - bounded proof
     - fv_row_gen proves by k-induction (depth 2) that no admitted row request is dropped or duplicated, that each runs as one well-formed sequence, and that every choice is a candidate by the choice rules: no column work on its VBA, no column head held by the row path on its VBA unless the row holds the aged-row token or goes before the holder by block order, a client row read first chosen only as its port's oldest unstarted row read while its port can reserve, and no candidate ranked ahead of it. Its environment admits at most one row per VBA at a time, so the order of rows within one VBA is checked by the row_gen unit tests and the row queue's simulation assertions (a_rank_total, a_pick_cand, a_block_order), not by the proof. cou_sva_row_gen, bound to cou_row_gen in the top-level build, checks that each row runs once with its direction at the unit's ports in every top-level test. The progress bound, restated as two steps at a reduced size (two RD_row and two WR_row entries, 4 columns, three VBAs, fair environment, ROW_AGE at most 3, bound 255 cycles), holds to a BMC depth of 48 cycles (fv_row_gen_live), which covers each step's bound for waits that start early but does not reach the composite bound; no unbounded form was tried on this change
   * - Planted faults of the row choice
     - weakness
     - M55, the planted fault on the claim order of the row queue, left dv/mutants/mutants.tsv with the column claims, because its line is gone (the table keeps a row only while its line exists and builds). No row of the table now targets the new choice rules (aged-row token, block order, return-space gate, training hold); the formal faults F11 and F19 cover the order rule and the token in the proofs only
   * - Formal planted fault F15
     - weakness
     - F15 (client heads stopped as in training at all times, in cou_qos_arb) is not caught: ``dv/formal/faults.sh BUILD F15`` reports fv_qos passing at bmc3 depth 30 with the fault applied, both on this RTL and on the RTL before the registered grant. While a client is watched, the harness assumes its head is eligible, which the fault rules out, so only a watch of the maintenance requester remains; the cause of the earlier catch at step 26 was not traced
   * - 64-byte reads behind a row read of their own port that waits for admission (row_overdue_claims)
     - specification gap
     - Every read over 600 cycles is one of port 3 (weight 1). It is queued on PC0 behind the port's own RD_row, the victim, which waits at the head of the port's queue, and the pieces of one port to one pseudo-channel are admitted in the port's order, so the read waits for that row. The RD_row waits for one of the four RD_row entries, which the rows of ports 0 and 1 (weights 8 and 4) keep taken, and port 3 takes a free one only while it is covered again, after the refill that follows the 8 and 4 rows that ports 0 and 1 are covered for at the reset quantum of 64. A simulation trace of seed 245 found the worst read (1,196 cycles from ARVALID) 3 cycles in the AR path, 1,103 cycles behind the RD_row at the head of the port's queue, none at the head itself and 87 from its admission to its first beat. During those 1,103 cycles every RD_row entry was taken for 1,088 cycles, 14 rows of ports 0 and 1 were admitted and two refills took place. The 92 reads over 600 in that seed waited 732 cycles behind the RD_row on average and at most 61 cycles at the head, and no read of port 2 went over 600. The specification's bound R allows 5 cycles to the head of the port's queue and counts no row read of the port that is ahead of the read and not yet admitted, so its rules allow this wait and the 600-cycle target is not met in this case. The test passed (worst 375) on the build before the ports reserved return space at read start, which was not traced Since the row entry class the RD_row can also be held at admission for up to 128 cycles while ports ahead of it in the row round need an entry; the worst 64-byte reads were 1,185, 1,215 and 1,209 cycles over seeds 245 to 247 in the CI run of this release (1,196, 1,201 and 1,185 before)
   * - Background column head waiting on its VBA
     - weakness
     - A background column head that waited on the row path's ownership of its VBA still counts as pending column work of that VBA once the ownership ends, until it is admitted, and it is admitted only while no weighted head is eligible. With the age cap at 0 and weighted heads that stay eligible (column streams of other ports, say), the rows of weighted ports on that VBA are therefore not chosen for as long as the background head waits. Nothing waits for a row of that VBA, so admission goes on, but those rows wait behind a request of weight 0. At a nonzero age cap the head is admitted by age. Found by review of the rule; no test measures it
   * - One-ID stream in weight_rewrite_rows_mixed_id
     - weakness
     - The port that alternates RD_row and 64-byte reads on one ID keeps eight bursts in flight, so after its weight rises from 1 to 8 its share goes only from 0.250 to 0.416 (0.251 to 0.401) against a target share of 0.500 (seeds 252 and 253). The test asserts that the shares move toward the new target shares, not that they reach them
   * - Returned row choice
     - weakness
     - A choice returned to the queue before its ACT A (refresh closing the VBA, or a column request admitted in the cycle of the choice) has already been charged against its requester's round credit, and is charged again when it is chosen again. It also gave up the aged-row token when it was first chosen and must win it back. Found by review of the row queue; not measured
   * - Refill and heads short of space
     - weakness
     - The deficit refill of the arbiter counts weighted heads that wait for queue space as wanting admission (o_want), while the specification's rules name eligible heads, and a head short of space is not eligible. Found by review; no test measures a difference in shares
   * - APB bridge acknowledge
     - weakness
     - ack_r, rdata_r and error_r of cou_apb_cdc have no reset, so that an acknowledge on its way to the APB side keeps its response through a core reset. A value left from power-up is cleared by the flush handshake that follows the first APB reset, or by the settle step after the core reset when no request is pending. This departs from the rule that control state is reset
   * - Seeds of background_stop
     - weakness
     - A stop needs about 20,000 cycles of one draw of the random delays, so on the earlier RTL each seed stopped in about half the runs. The seeds in the list are ones that stopped it (301, 302, 305, and 302 with assertions off). The test's own check flags only command gaps over 5,000 cycles with bursts waiting, and relies on a_pc_progress for shorter ones
   * - Device model during timing writes
     - weakness
     - While a timing register write is in its APB transfer, the device model checks an interval that starts then against the lower of the old and new values, because either may apply. A command that breaks the new value in that window by less than the difference is not caught
   * - Column window held by work that cannot issue yet
     - weakness
     - The column scheduler's work flag keeps the command arbiter's column window open for up to 64 cycles while its only issuable work still waits on an interval, which can cost row throughput in mixed traffic; not measured beyond the listed tests
   * - Refresh behind a stream of hits
     - specification
     - A batch waits until no column request is queued for its VBA, so under a continuous stream of hits to that VBA it waits for its postponement cap, as specified
   * - Refresh counter loads and timing writes
     - weakness
     - cou_refresh loads its tRFCpb and tRREFD counters a cycle after the REFPB grant, from the timing values of that cycle, while the hold flags that cover the grant cycle use the values at the grant. A write to the timing registers that lands between the two mixes old and new values for that one batch. The tests and fv_refresh keep the timing table constant while refresh runs
   * - Interval counters and timing writes
     - weakness
     - The same holds in cou_timing_bank and cou_timing_bus: the flags that cover the cycle after a grant use the timing table as it stood at the grant, and the counters load a cycle later from the table of that cycle. A command granted in the cycle in which a timing write reaches the table therefore counts its first cycle with the old value and its later cycles with the new one, so its intervals meet the smaller of the two. The assertions a_bank_now, a_channel_now and a_group_now check the flags against the table at the grant, and timing/rand_live_write checks every exact-check answer against the smaller values while intervals from before a write are open and against the model once they have run out. RL and WL are not written under traffic in that test
   * - APB reset input to PREADY
     - specification
     - o_pready is gated by i_prst_n so that it is low in every cycle of an APB reset, as the specification requires. With the APB ports of cou_apb_cdc timed at 533 MHz and half the period on each side, this one-gate path misses setup in the routed unit by 84.8 ps at WC and 39.1 ps at BC (``make pnr``, commit 6386b83), and by 140.2 ps before placement. The path from i_rst_n to o_reg_req is gone, because the request is no longer gated by the core reset
   * - APB transfer finished by the core as a core reset begins
     - specification
     - The APB side sees the acknowledge fall a few i_pclk cycles after the core drops it, so a transfer that the core finished just before a core reset can complete with OKAY in the first cycles of the reset. The interface specification states this case. regs/core_reset_ack checks that every other transfer in flight completes after the reset
   * - Scoreboard
     - weakness
     - Reads in flight together on one block are checked against one admission order shared with the writes in flight, so a port's later read never sees an older value than its earlier one and two ports cannot see two writes in opposite orders, and each B is matched to the oldest write of its ID, with a B that fits only a younger write reported. Not checked: the order of a port's reads across blocks (AR order holds per pseudo-channel, the scoreboard keeps it per block); reads on a block whose outcomes with its reads pass 2,048 are checked one by one until its last open read retires, and a block whose write orders pass 16,384 keeps the bytes of its writes in flight unchecked; two OKAY B of one ID whose WLASTs are both accepted look the same at the port, and R beats are taken for the oldest read of their ID, so those orders show only through the data of later reads
   * - Drift checks in the testbench
     - weakness
     - The round checks rebuild the tracker's windows from the training windows on the model's eyes, so a test whose eyes drift during training cannot run them and fails. A write probe's pass is taken from its read-back data, as the controller does, so a read-back bit sampled outside its read eye fails the write probe in the model as in the design (25 such read-backs in train_drift_write on PC0, reported as read-back fails inside the write eye). The grouping of a round's accesses and its first direction are counted but not checked, because the column scheduler may reorder them (at most 5 of 24 rounds with more than two turns of their own accesses)
   * - Planted fault M56 with the grouped drift rounds
     - weakness
     - M56 (the drift round steps a bit without checking that the registered lookup names it) survives the maint unit testbench on this RTL (``MUTANT_JOBS=1 dv/mutants/run.sh build M49 M54 M56``: M49 and M54 killed, M56 survived), and is waived with its reason in dv/mutants/waivers.txt, the second of the at most two rows that stand without a kill (M37 is the first, proved equivalent). A reading of cou_drift_round and cou_drift finds no reachable case in which the check changes what a round does. A step reaches a round only in the cycle after a lookup grant of its own pseudo-channel, and a grant needs the round's slot request, which is raised only while an enabled probe-tap pass has sets left or while an update pass runs. In those states every granted step advances the bit, so the registered lookup names the bit in hand. A step that follows the last bit of a pass finds the round in a state where the step is read only by its lookup outputs, and these are not registered because the round raises no slot request. A drift disable does not stop an update pass and drops the step of a probe-tap pass together with its request, a slot turn moves the step with its own lookup, a core reset clears the pending step, DRIFT_PERIOD only times the next start, and the PHY control port gives the drift tracker no back-pressure. The argument was made by reading the RTL. No test drives these cases and no formal equivalence proof was run
   * - Specification gaps found by the tests
     - specification
     - The specification does not say whether the 5% share tolerance is relative (the tests take it so), between which events the 600-cycle wait runs (the tests take ARVALID to the first R beat), or give a figure for a write's time from B to the device, a 64-byte read under column-only load, a RD_row behind 64-byte reads, or shares at weights other than 8/4/2/2. It bounds training at 160,000 cycles with no client traffic waiting and gives no figure for the drain of started client work ahead of it, so rready_stall_rows holds the time after the first MRS on PC0 to that bound and reports the drain (105 cycles)
   * - Lead VBA of the column scheduler
     - weakness
     - The lead VBA's order holds only while the command arbiter grants its offers: a refused offer lets a ready bank of another VBA go in its place, so col_sched/row_ends runs without refusals (with 20% refusals it failed on 10 of 31 seeds, where four to six hits of the other pair went first against the three it allows and in two of them the precharge of the bank with a miss came after the other pair's last hit). The lead's stage 2 logic lies behind the ready vectors and has not been synthesized, so its setup slack at 533 MHz is not known
   * - Hit flags of the column scheduler
     - weakness
     - Queued hit flags change only when a bank opens or closes, which relies on at most one bank opening per cycle; an assertion checks it in simulation only
   * - Hot page with a large hit cap
     - weakness
     - The write-miss wait behind read hits grows with HIT_CAP: 352 cycles at HIT_CAP 63 against the 300-cycle bound that col_sched/hot_page_write states for the default of 16
   * - Core reset between a WR and its data
     - specification
     - The write-data launch queue is reset with the core, so such a block holds whatever the PHY drove (specified as undefined)
   * - cou_timing write data-bus map
     - weakness
     - Reads whose burst lies more than 128 tCK after their command fall back to blocking writes until the burst ends; no test or proof reaches that case
   * - Setup timing at 533 MHz
     - missed after ten whole-design runs
     - The tenth whole-design run (commit 6386b83, ``make synth`` top cou_hbmc) has register to register -194.7 ps on 409 endpoints, against -243.0 ps on 1,131 in the ninth. The maintenance port no longer passes the admission grant to the training engine (cou_maint +151.8 ps), and the burst table and admitted rows of cou_axi_port take the grant a cycle later (-43.7 ps, now at rsv_ok_r). The worst path runs from the admission grant through the row generator's offer and the pick of cou_cmd_arb into the legality table that cou_timing prepares from its next state (-194.7 ps, against -119.1 ps into the bus turn state in the ninth run). cou_row_gen misses from the refresh counter to its VBA state (-186.6 ps). The unit tops of make synth miss under half-period port delays as well: cou_qos_arb input to register -353.5 ps and register to output -179.6 ps, cou_col_sched input to register -421.1 ps (unit runs before placement). Only the whole-design top of make synth was run on this RTL. Earlier finished runs: ninth -243.0 ps, eighth -232.7 ps, seventh -300.1 ps, fifth -633.2 ps, fourth -255.2 ps, third -1,160.5 ps, second -125.0 ps and first -46.5 ps (the best, on an earlier RTL)
   * - Layout (make pnr)
     - missed, make pnr fails
     - Runs of syn/pnr.sh, two cores per unit; doc/architecture.rst (Layout, Routed units) gives every figure and the commit of each. Pass: cou_maint_port (6386b83, 5,143 cells, setup +87.9 ps WC, hold +13.5 ps WC and +22.4 ps BC), cou_regs (6386b83, 10,639 cells, setup +248.5 ps WC, hold +24.6 ps WC and +23.3 ps BC), cou_phy_if (98782f6, 3,294 cells at 25% utilization, setup +633.2 ps WC, hold +9.5 ps WC and +18.9 ps BC), cou_addr_map (98782f6, setup +51.7 ps WC, hold +31.5 ps BC), and from earlier runs on RTL unchanged since, cou_refresh (setup +152.3 ps WC, hold +9.4 ps WC) and cou_rdpath (the check with its routed tree figure, hold +0.6 ps WC). Fail on setup with every net routed, 0 DRC violations and hold met at both corners: cou_apb_cdc -84.8 ps WC (6386b83, i_prst_n to o_pready, required by the specification), cou_cmd_arb -210.8 ps WC (6386b83, i_col_work to o_mrs_grant), cou_row_gen -347.2 ps WC (6386b83, i_adm to the row queue's credit), cou_train_store at reduced size -659.0 ps WC (98782f6, its lookup from input to output), and on 98782f6, changed since and not laid out again, cou_drift -567.5 ps WC and cou_qos_deficit -321.4 ps WC; cou_timing's last finished layout (848ffcd, -481.2 ps WC) is of the RTL before the registered legality table. No result: cou_wbuf (stopped in clock tree synthesis at the hold-buffer limit, then on congestion in global routing), cou_rdpath laid out again (stopped by the kernel for want of memory at 10.8 GB), cou_col_sched at reduced size (stopped unfinished in global placement) and cou_timing on 6386b83 (still in detailed routing after 50 minutes when the runs closed). Not run: cou_axi_port and cou_maint at reduced sizes, cou_qos and cou_train. The earlier layouts on older RTL gave cou_cmd_arb -535.9 ps WC (i_hold_wr to o_issued), cou_apb_cdc -95.1 ps WC (i_rst_n to o_reg_req) and cou_regs -127.4 ps WC (i_reg_req to o_res_req)
   * - Return space freed in ring order
     - weakness
     - A port frees the slots of sent beats back to its ring in ring order, so while R beats of one ID pass those of another its free space is below the specification's F, and a column read or a row can wait longer than the specification requires. The limit of two parked rows among the four RD_row entries is kept by the ports from each other's registered parked flags, and a port's promote flag is raised the cycle after the column read reaches its queue head. The hold of a read head is a gated valid on the admission path, whose timing was not synthesized
   * - 64-byte read bound for reads queued deep
     - specification gap
     - The specification's sum is 507 cycles at the head of a port's queue and 556 behind a row read of its own ID, but 637 and 702 cycles for reads queued three and four deep on one port with a refresh batch in the wait (483 and 548 without), and 621 for a read behind two unstarted row reads of its port, above the 600-cycle target (doc/interface.rst, Latency bounds)
   * - Coverage gaps
     - unreachable cover points
     - dv/cov/gaps.txt lists three cover points, each unreachable with its reason. PREA in command phase 1 (the named point and its cross bin) cannot occur, because PREA is only the first command after a core reset, so the requirement of every command kind in both phases is not met for PREA. c_token_lost_reserve (a token holder whose port loses its return space while it waits) cannot occur by the specification's rules, because a parked row read neither takes nor keeps the token and a row read that is not parked stays so until it starts. The partner-refresh case is reached as a WR_row admitted while its VBA's batch is owed (c_wr_row_refresh_due, c_wr_row_then_refresh_same_vba) and a WR_row head held between the two REFPB of the batch (c_wr_row_held_in_batch), because the specification closes the whole VBA for its batch. make coverage has not been run on this release's suite; the figures of the corner cases and of train_short_of_entries come from single runs of COVERAGE=1 group builds
   * - Row start and 64-byte read bound monitor (cou_bound_mon)
     - weakness
     - The monitor in every top-level test sees only the ports, the PHY commands and APB. It takes a row's start as the ACT A of its recognised sequence, and starts a row read's clock no earlier than the ACT A of its port's older row reads, so that clock can start a few cycles late by the time from an older row's choice to its ACT A. It checks 64-byte reads at the requirement's 600 cycles and only counts those above the specification's 507. Reads and rows outside the specification's cases (the recovery after a core reset, another port's 64-byte traffic, maintenance traffic, training, RREADY low, an older row read of the port, two refresh batches, weight 0, registers off reset) are left out and counted per rule in each test's log, so in tests with 64-byte traffic on several ports most reads are not checked
   * - Urgent-write bound check
     - weakness
     - full_queues and read_behind_write_stream take each write's admission from the admission output inside the design (tb_top.dut.adm_valid and adm), which is the specification's ordering point but not a port. The bound's hit-run term assumes that reads arriving later in the write's bank are not older than the capped run, which a long run of other banks' reads could break
   * - Unit input-to-output paths
     - weakness
     - Some units pass an input to an output without a register: the grant of cou_qos_arb (i_req to o_req_grant, -1,013.5 ps in its unit run), the admission into the offers of cou_row_gen (i_adm to o_bank_need, -343.5 ps routed), the pick of cou_cmd_arb (i_col_work to o_mrs_grant, -210.8 ps routed, with its budgets), the lookup of cou_train_store (-659.0 ps routed), cou_train (i_look_tap to o_phyctl) and cou_drift (i_enable to o_phyctl). The exact check of cou_timing and the grant paths of cou_maint_port and cou_regs no longer do. Laid out alone under half-period port delays, such a unit cannot pass, and the slack of these paths in the block is measured only by the whole-design run
