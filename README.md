# Courante-HBMC

Courante-HBMC is a stacked-DRAM channel controller in SystemVerilog. It drives
one HBM-class channel of two pseudo-channels behind four 512-bit AXI4 ports.
It runs native 4 KB row reads and writes over a virtual bank of two physical
banks beside an FR-FCFS scheduler for 64-byte accesses, with weighted
admission between tenants, per-bank refresh, SECDED over every 64-bit word,
PHY training and drift tracking, and an APB register file. It ends at a
decoded-command PHY interface with two command phases per controller cycle.
The target clock is 533 MHz on ASAP7.

```
 AXI0..3 --> cou_axi_port x4 --------------+          cou_hbmc_pc x2 (per pseudo-channel)
   ^         (cou_addr_map, return buffer)  v
   |          cou_qos (channel deficits) --> cou_qos_arb --+--> cou_col_sched --+
   |                  ^  maintenance port                  +--> cou_row_gen ----+--> cou_cmd_arb --> cou_phy_if --> PHY
   |                  |                                         cou_refresh ----+        ^ exact check
   |          cou_maint (cou_train, cou_drift) --> MRS, PHY control             cou_timing
   +---- return buffer <-- cou_rdpath (lane capture, SECDED) <------------------------------------+
                           cou_wbuf (write buffer, RMW merge, launch) --> cou_phy_if
 APB --> cou_apb_cdc --> cou_regs (timing table, QoS, partitions, refresh, training, counters)
```

## Features

The list below is what this release contains and what its tests exercise.

* Four AXI4 slave ports of 512 bits: INCR, WRAP and FIXED bursts, narrow
  transfers, up to 37 outstanding read and 34 outstanding write bursts per
  port (32 in each burst table, two in each of the AR and AW skid buffers,
  and three reads whose last beat waits in the R output queue), R in AXI ID
  order from a 16 KB return buffer per port, B after WLAST and
  admission. Return space is reserved in each port's request order when a
  read starts, reads of one ID are admitted in request order across both
  pseudo-channels, an R burst starts only once every piece of it is admitted,
  and a port holds at most one parked row read per pseudo-channel.
* Address mapper and firewall: pseudo-channel, virtual bank, bank, row and
  column decode, row and column classification, per-port partitions, the
  maintenance region and illegal bursts answered with SLVERR.
* Row requests: a 4 KB aligned burst with the row hint becomes one RD_row or
  WR_row. A row write with a partially strobed word is demoted to 64 column
  writes.
* QoS: one deficit per requester for the whole channel, charged by
  admissions on either pseudo-channel, weighted visits, a refill held back
  only for 4 cycles after a row admission while the requester still covers
  another row, no idle admission while an eligible head waits,
  reservations, age cap with
  charging, weight 0 as background, live reweighting, one class per head from
  the class table of the specification (row ownership of the VBA, block
  order, the aged-row token, refresh, and row read entries kept for the
  ports ahead in the row round for at most 128 cycles) and VBAs closed by
  refresh.
* Row command generator per pseudo-channel: four RD_row and four WR_row
  entries, the virtual-bank sequence (ACT A, ACT B, 64 alternating columns,
  auto-precharge last on each bank) timed from the actual activate times,
  sequences pipelined across VBAs, one total order for the next sequence (the
  aged-row token with ROW_AGE, promotion, the weighted round, age), rows of one
  VBA passing each other except within a 4 KB block with a row write, VBA
  ownership from the choice in the four-state VBA model, and the start event
  of a row read for the ports.
* Column scheduler per pseudo-channel: 64 read and 32 write entries,
  two-stage FR-FCFS selection, hazard ordering, watermark drains, urgent
  writes, a hit-run cap, read-modify-write for every partially strobed word,
  and close or block requests from the row path and refresh.
* Command arbiter: a running sequence owns the column slots, a bounded
  column window between sequences, row-class priority forced refresh, row
  activates, column ACT and PRE, refresh not yet due, MRS, and an exact
  re-check of every command against the timing tracker, which keeps the
  owning path per bank.
* Refresh engine per pseudo-channel: REFpb batches over the two banks of a
  VBA every 2 x tREFIpb, tRREFD apart, VBAs in round robin, postponement
  while busy up to REF_CTRL, forced batches within a stated bound, and a
  refresh of every VBA after a core reset before admission reopens.
* Training engine and drift tracker through the normal data path: read
  gate, per-bit read and write deskew, a read Vref by read delay sweep, and
  periodic rounds per pseudo-channel that track both edges of every read and
  write eye with four probe-tap sets per direction, group their accesses by
  direction within the maintenance requester's reservation, and step the main taps one tap at a time through shadow
  registers committed in a data cycle that the round keeps idle.
* Data path: write launch at WL with phase and word mask, SECDED (72,64),
  poisoned check bits after an uncorrectable read-modify-write, per-lane read
  capture, error log, counters and interrupt.
* APB register file on its own clock, asynchronous to the core clock and at
  up to 533 MHz, with the full register map, refresh, drift and training
  status, per-port bandwidth and latency counters, and a C header
  (sw/cou_hbmc_regs.h).

## Documents

| Document | Contents |
|---|---|
| doc/interface.rst | Ports, address map, transactions, ordering, DRAM interface, refresh, training, resets and register map |
| doc/architecture.rst | Microarchitecture by unit, the latency and refresh bounds and the synthesis results |
| doc/design_review.rst | Review findings and the tests that cover them |
| doc/formal.rst | The SymbiYosys proofs and their results |
| doc/test_plan.rst | Features mapped to tests and cover points, and the coverage results |
| doc/results.rst | Every measured result in full, and the known issues with their figures and analysis |
| doc/ordering_model.rst | The Murphi ordering models and their results |
| sw/cou_hbmc_regs.h | C register header |

## Running the tests

The test command is:

```
make ci
```

It starts six checks at once and writes the wall time of each to
build/ci_times.txt: `make lint` (Verilator -Wall and slang), `make test` (unit
testbenches and the top-level suite in Verilator with random initial state and
assertions on; the suite is built as four binaries, one per group of tests, in
parallel), `make elab` (Yosys structural check), `make coverage`, `make formal`
and `make mutants-ci` (the planted faults of the units whose tests pass, built
in copies that share a compiler cache filled by one build of each unit as it
is). `.ci/run` installs what it needs (ccache among it) and calls it.

Within `make ci` the tests run with line and user coverage instrumentation
(`COVERAGE=1`), and `make coverage` merges the data of every unit and
top-level run and reports line and branch coverage of rtl/ per file and in
total. It fails below 90% of either, on a cover point that is never hit and
not listed in dv/cov/gaps.txt, and on a listed one that is hit. Exclusions
are read from dv/cov/exclusions.txt, each with its reason. `make formal` runs
the SymbiYosys proofs in parallel (FORMAL_JOBS) with a wall-clock limit per
proof, and fails on any proof that is not decided within it. `make
formal-faults` runs each proof's planted fault on a copy.

`make model`, `make synth`, `make pnr`, `make netlist-reset` and `make
netlist-top` also run outside CI; the last four need FLOW_HOME set to the
OpenROAD flow. `make synth` synthesizes and times the full-size design, its
command path alone and eight units, SYNTH_JOBS tops at a time. The block is
past 40,000 cells, so `make pnr` lays it out unit by unit: the 18 units of
COU_UNITS in syn/config.mk, PNR_JOBS at a time, from one config and one SDC.
Every module instance lies in one of them, except the glue of cou_hbmc and
cou_hbmc_pc. Four units past 40,000 cells are laid out at reduced sizes set
in the same config: cou_col_sched with 16 read and 8 write entries,
cou_axi_port at 256 data bits with 8 IDs and 4 bursts, cou_train_store with
4 lanes and cou_maint with 2 (doc/architecture.rst, Layout). PNR_UNITS picks
a subset. The two netlist checks take the routed netlist of NETLIST_UNIT
(cou_refresh by default).

## Measured results

Each row gives one figure and the make target that measured it. Simulation
figures come from the top-level suite (`make test-top`, which `make test`
runs) unless a unit testbench is named. doc/results.rst gives every figure in
full, with its seeds and the figures it replaced. The whole-design synthesis
ran on the RTL of this release (commit 6386b83). The units were laid out on
this release's RTL or on earlier RTL that they share with it, except
cou_drift and cou_qos_deficit, which were not laid out again after their last
change; doc/architecture.rst (Layout) names the commit of each.

| Target or check | Requirement | Measured | Make target |
|---|---|---|---|
| Row streaming, RD_row on both pseudo-channels, refresh on | at least 90% data-bus utilization | 99.97% over 100,000 cycles | `make test-top` (row_stream_refresh) |
| Refresh overhead, refresh on against off | at most 3.7% | 0.03% | `make test-top` (row_stream_refresh) |
| Row streaming at odd timings, refresh on | no gap in a sequence | 100.00%, 0 of 1,250 sequences with a gap | `make test-top` (row_stream_odd) |
| Requirements' RD_row and WR_row examples | one sequence each, data checked | one sequence each; 64 column commands when unhinted | `make test-top` (row_ar_example, row_aw_example) |
| 64-byte read while another port streams rows | at most 600 cycles | worst 343 cycles over the latency tests with refresh forced | `make test-top` (row_read_latency, row_read_latency_forced, row_read_latency_passes) |
| 64-byte reads four deep to VBAs with queued rows | at most 600 cycles | worst 310 cycles, 0 of 160 over | `make test-top` (row_claims_four_deep) |
| 64-byte reads beside row streams, behind the port's own RD_row | at most 600 cycles | worst 1,215 cycles, missed (known issue) | `make test-top` (row_overdue_claims) |
| 64-byte reads to the VBA of the youngest queued row | at most 600 cycles | worst 243 cycles, 0 of 400 over | `make test-top` (row_aged_pattern) |
| 64-byte read behind a RD_row of its own port | at most 600 cycles | worst 419 cycles (same ID), 287 (other ID) | `make test-top` (row_then_col_read) |
| 64-byte reads against a one-VBA row stream | at most 600 cycles | worst 120 cycles | `make test-top` (row_one_vba_stream) |
| Lone 64-byte read on an idle controller, AR handshake to R beat | 43 cycles (specification) | 43 cycles for 19 of 20 reads to closed banks, one met a refresh batch; shortest 43 of 20 reads to spread blocks | `make test-top` (read_latency_idle, lone_read_latency) |
| Shares at 8/4/2/2, 64-byte reads | within 5% of weight share | worst relative error 2.48% over 11 windows | `make test-top` (shares_8422) |
| Shares at 8/4/2/2, 8-beat reads to random blocks, IDs 0 to 7 | within 5% of weight share | 0.486/0.257/0.129/0.128 and 0.485/0.257/0.129/0.129, worst relative error 3.36% | `make test-top` (shares_8422_col_spread) |
| Shares at 8/4/2/2, RD_row streams | within 5% of weight share | worst relative error 0.48%, port 0 0.4996 to 0.5000 | `make test-top` (shares_8422_rows) |
| Shares at 8/4/2/2, half of the bursts RD_row and the rest 8-beat column reads | within 5% of weight share | port 0 0.487 to 0.490, worst relative error 4.88% (port 2) over 11 windows | `make test-top` (shares_8422_mix) |
| Shares at 8/4/2 while port 3 stalls RREADY | within 5% of the capped target shares 0.500/0.333/0.167 | worst relative error 0.33% over 6 windows | `make test-top` (rready_stall_rows) |
| Weight rewrite with requests queued | share follows the new weight | 0.248 before, 0.497 after | `make test-top` (weight_rewrite_rows) |
| Shares at 8/4/2/2, RD_row to random blocks, IDs 0 to 3 | within 5% of weight share | 0.494/0.251/0.128/0.127 | `make test-top` (shares_8422_rows_random) |
| Shares at 8/4/2/2, RD_row with one ID per port | within 5% of weight share | 0.499/0.250/0.125/0.125 | `make test-top` (shares_8422_rows_one_id) |
| Shares at 8/4/2/2, one RD_row per eight 8-beat reads to random blocks | within 5% of weight share | 0.278/0.256/0.233/0.234, missed (known issue) | `make test-top` (shares_8422_mix_random) |
| Shares at 8/4/2/2, RD_row over the whole row space, IDs 0 to 3 | within 5% of weight share | 0.489/0.252/0.130/0.130 (seed 416); 0.477/0.250/0.133/0.140 (seed 421), missed (known issue) | `make test-top` (shares_8422_rows_spread) |
| Shares at 8/4/2/2, one RD_row per eight 8-beat reads over the whole row space | within 5% of weight share | 0.284/0.258/0.226/0.232 and 0.276/0.266/0.231/0.228, missed (known issue) | `make test-top` (shares_8422_mix_spread) |
| Weight lowered with rows queued, 8 to 3, 8 to 2 and 1 to 0 | share falls toward the new target, assertions on | 0.420 to 0.349 (target 0.333), 0.421 to 0.262 (0.250), 0.145 to 0.068 (0) | `make test-top` (weight_lower_rows) |
| 64-byte read after the B of a write to its block, row load | at most 600 cycles | worst 167 cycles | `make test-top` (write_read_load) |
| 64-byte reads behind three write streams | at most 600 cycles | worst 389 cycles | `make test-top` (read_behind_write_stream) |
| Urgent write to its command | at most 235 cycles (specification) | worst 58 cycles | `make test-top` (full_queues, read_behind_write_stream) |
| Column read and write queues full on both pseudo-channels | reached and asserted | read queues full 604 cycles, write queues 374 | `make test-top` (full_queues) |
| Four ports streaming 4 KB column reads | at least 1.8 beats per cycle (specification) | 1.933 beats per cycle | `make test-top` (read_stream_bw) |
| Refresh at its cap under column hits | batch within 179 cycles | 17 cycles | `make test-top` (refresh_cap_hits) |
| WR_row while its VBA's batch is owed or running | waits or goes first as specified, data read back | 46 admitted while owed, a head held between the two REFPB, 0 overlapping, every beat read back | `make test-top` (row_wr_refresh_batch) |
| Training while the maintenance requester lacks a queue entry | training within 160,000 cycles | 145,986 cycles, settings as expected | `make test-top` (train_short_of_entries) |
| Admission model counterexamples (crossed IDs, stalled R) | no deadlock, R in ID order | 12 rounds, 7,032 beats checked, 0 errors | `make test-top` (row_adm_crossed) |
| Stalled R channel beside other ports' reads, writes and training | read within 600, writes done, training finishes | read 81 cycles, writes done, training 138,786 cycles | `make test-top` (rready_stall_others) |
| Aged-row token dropped at train_start | the free token goes to the earliest aged row after training | that row starts first (ACT A +10 cycles, old holder +95) | `make test-top` (train_token_drop) |
| Column read of an ID behind two RD_row of that ID whose choice can be returned | no read returns older data than an earlier read of its ID | 0 of 480 rounds with the read ahead of the row, every beat checked | `make test-top` (row_choice_return) |
| Weight-0 port beside rows and mixed traffic at 8/3/2/0/2, 200,000 cycles | no pseudo-channel stops | longest gap with bursts waiting 376 cycles, 693 at QOS_AGE_CAP 0 and refresh off | `make test-top` (background_stop, background_stop_quiet) |
| Reservations adding up to a whole queue | lone access answered, training finishes | every lone read and write within 600 cycles, training in 146,130 cycles | `make test-top` (reserve_full_queue, reserve_full_train) |
| Timing registers rewritten under traffic, assertions on | no interval broken, data checked | 67 to 76 writes per run, 0 errors | `make test-top` (timing_rewrite_live) |
| First drift rounds after DRIFT_PERIOD is set from 0 | PC1 half a period after PC0 | 1,000 cycles after PC0 at a period of 2,000 | `make test-top` (train_drift_first) |
| APB read or write met by a core reset, i_pclk 7,013 ps and 10 ns | after the reset, or with OKAY within four i_pclk cycles of its start if the core had made the access | 25 of 124 inside the reset, at most 3.51 i_pclk cycles in, each OKAY with the access's response | `make test-top` (apb_core_reset_read, apb_core_reset_write) |
| Core reset under row traffic, access in the first cycle after it | accepted and completed | all three accepted in the first cycle, data checked | `make test-top` (reset_mid_row_stream) |
| Training, every bit centered | within one tap of the true center | worst 0.99 taps, 20 of 20 seeds | `make test-top` (train_center) |
| Training time | at most 160,000 cycles (specification) | 139,248 cycles | `make test-top` (train_center) |
| Drift tracking at one tap per 10 us | within two taps, 0 errors, at most 1% | worst 1.65 taps, 0 errors, 0.544% | `make test-top` (train_drift) |
| Drift tracking of write eyes | within two taps, 0 errors, at most 1% | worst 1.62 taps, 0 errors, 0.712% | `make test-top` (train_drift_write) |
| Drift update among read data on its byte | never on a data window | 0 of 12 commits on a data window, 0.896% | `make test-top` (train_drift_collide) |
| Drift under read, turning and write streams | within two taps, 0 errors, at most 1% | 0.919%, 0.529% and 0.953% | `make test-top` (train_drift_read_stream, train_drift_turn_stream, train_drift_write_stream) |
| Data cycles of a drift round under a four-port column read stream | at most 1% at the reset DRIFT_PERIOD, within the charge of 27 | 23.6 (0.842%) and 26.0 (0.928%) on VBAs 2 and 5 and on random VBAs, 14.5 and 23.4, 21.4 and 21.8 on other VBAs; 36.5 (1.305%) with a client stream on VBA 7, missed (known issue) | `make test-top` (train_drift_read_loss, train_drift_read_loss_random, train_budget_column_stream, train_budget_column_random) |
| Data cycles of a drift round with client streams on VBA 7 of both pseudo-channels | at most 1% at the reset DRIFT_PERIOD, within the charge of 27 | 30.6 to 39.0 (1.09% to 1.39%), missed (known issue) | `make test-top` (train_drift_vba7_stream) |
| Drift after a core reset mid-round and retraining | as train_drift | 0 errors, worst 1.64 taps | `make test-top` (train_reset_mid_round, train_reset_drift) |
| Top-level tests | all pass | 176 runs of 102 tests: 163 pass, 11 listed failures, 2 runs of listed tests passing | `make test` |
| Unit testbenches | all pass | 260 of 262 runs, 2 listed failures (col_sched maint_round) | `make test-unit` |
| SymbiYosys proofs, six properties of the requirements | proved at small sizes | 16 of 16 proofs; depths in doc/formal.rst | `make formal` |
| Planted faults (deliberate test bugs, 52 rows) | every one caught, at most two waived | 50 killed, M37 proved equivalent, M56 waived | `make mutants-ci` |
| Line and branch coverage of rtl/ | at least 90% each | 99.4% lines, 98.1% branches; 3 unreachable cover points listed | `make coverage` |
| Murphi ordering models | no error | admission 252,093 and 205,796 states (three entries), no error | `make model` |
| CI time | aim of 30 minutes | 86.9 minutes with four layouts and a whole-design synthesis running beside it, missed (known issue) | `make ci` |
| Whole-design synthesis, ASAP7 | reported | 1,076,658 cells, 132,725 flops, 140,130 um2 of cells and 138 macros (37,150 um2) | `make synth` |
| Setup at 533 MHz, ASAP7 WC, before placement | no negative slack | register to register -194.7 ps on 409 endpoints (was -243.0 ps on 1,131), input to register +127.7 ps, register to output +577.6 ps, from i_rst_n -866.4 ps, missed (known issue) | `make synth` |
| Layout of every unit, ASAP7, 533 MHz (unit by unit, four at reduced sizes) | routed, 0 DRC, no negative slack at WC and BC | 6 of 18 units pass (cou_maint_port, cou_regs, cou_phy_if, cou_addr_map, cou_refresh, cou_rdpath); cou_apb_cdc (-84.8 ps WC), cou_cmd_arb (-210.8 ps), cou_row_gen (-347.2 ps) and cou_train_store (-659.0 ps) route with 0 DRC and miss setup; 8 units have no result on this RTL, missed (known issue) | `make pnr` |
| Read path unit synthesis, 533 MHz, ASAP7 WC, before placement | no negative slack | register to register +706.6 ps, input to register +295.3 ps, register to output +631.2 ps | `make synth` step (top cou_rdpath) |
| Routed netlist from X through reset, Icarus | every control output known | this release: cou_regs, 20 outputs known; cou_maint_port leaves its result payload o_ret_pass and o_ret_result unknown and cou_apb_cdc its request payload (known issues). Earlier releases: cou_refresh and cou_cmd_arb, all outputs known; cou_rdpath cannot run for want of a RAM macro model | `make netlist-reset` |
| Top-level test with a routed netlist | passes, data checked | on the routed netlists of earlier releases, not run on this release's layouts: cou_refresh, cou_apb_cdc and cou_regs netlists: smoke passes, 0 errors | `make netlist-top` |

## Known issues

Each line is a missed target, a failing test, a feature limit or a weakness
found by review, with its reason. doc/results.rst gives the figures and
analysis of each.

| Item | Kind | Reason |
|---|---|---|
| shares_8422_mix_random, shares_8422_mix_spread | missed after five attempts, cause traced | with one RD_row per eight 8-beat reads to random blocks port 0 gets 0.276 to 0.284 against 0.475; its queue heads are held for the per-ID order, return order and return space in about two thirds of the cycles and most of its 32 bursts wait behind an older burst of their ID; no form tried came near the target |
| shares_8422_rows_spread seed 421 | missed | RD_row over the whole row space gives 0.477/0.250/0.133/0.140 (port 3 12% above its share) on seed 421 while seed 416 passes; the row entry class is held at most 128 cycles |
| row_overdue_claims | specification gap | a 64-byte read waits up to 1,215 cycles behind its own port's RD_row, which waits for a row entry, up to 128 cycles in the row entry class, and a refill; the specification's bound does not count such a row |
| train_drift_vba7_stream, train_budget_column_random | missed | with client column streams on VBA 7, whose two banks hold the maintenance row, a drift round takes 31.2 to 41.0 data cycles (1.12% to 1.47%) and 36.5 (1.305%) against 1% and its charge of 27, because the round closes the client row, opens the maintenance row and opens the client row again, and some rounds open the maintenance row twice in a bank or force a second pair of bus turns |
| train_drift_write_loss | missed | beside client write streams a drift round takes 34.3 to 54.8 data cycles (1.23% to 1.96%) against 1% and its charge of 27, because the column path turns to the round's reads after two of its four probe writes, so its write group does not go out in one run and the round forces two turns of each direction |
| col_sched maint_round | failing unit test | the maintenance row is activated again in a bank when client misses wait there between the probe reads and the read-backs, though the queued probe writes hit it; cause not found |
| Row entry class | limit | a row read held by the class for 128 cycles can then wait for space without a bound, and the QoS proofs cover the limit cut to 4 cycles; the unit test of the limit gives a weight-0 port round credit, which the row generator never does |
| Bus turn | limit | a turn issues one cycle after tRTW or tWTR allows it; the drift charge counts it |
| 64-byte reads queued deep | specification gap | the specification's sum is 637 and 702 cycles for reads three and four deep with a refresh batch |
| Read behind two unstarted row reads of its port | specification gap | the specification's sum is 621 cycles |
| Setup timing at 533 MHz | missed after ten whole-design runs, make synth fails | the admission grant, made late in the cycle, reaches the legality table of cou_timing through the row generator's offer, the command pick and the tracker's next state (-194.7 ps) and the return-space flags of cou_axi_port (-43.7 ps); cou_row_gen misses from the refresh counter to its VBA state (-186.6 ps); the unit tops of make synth also miss under half-period port delays (before placement, cou_qos_arb input to register -353.5 ps and register to output -179.6 ps, and cou_col_sched input to register -421.1 ps); of make synth only the whole-design top was run on this RTL, the other tops in unit runs; paths from i_rst_n miss before placement because the reset fans out unbuffered; best register to register -46.5 ps, on earlier RTL |
| Legality table of cou_timing | weakness | registering the table took the exact check off the tracker's input-to-output path, but the table is prepared from the next state, so in the whole design the tracker's worst path went from -119.1 ps to -194.7 ps |
| Hold at unit inputs | met where laid out again | the minimum port delays now start from the earliest clock arrival of the unit's own tree at BC plus a flop's clock-to-output delay; they hold only while neighbouring units start their registers no earlier, which only a block layout can check, and at WC they are pessimistic, because the BC figure serves both corners |
| Layout | missed, listed by unit | make pnr fails: cou_maint_port, cou_regs, cou_phy_if and cou_addr_map pass on this release's RTL or unchanged RTL, and cou_refresh and cou_rdpath from earlier runs; cou_apb_cdc (-84.8 ps, i_prst_n to o_pready, which the specification keeps combinational), cou_cmd_arb (-210.8 ps, i_col_work), cou_row_gen (-347.2 ps, the admission into the row queue), cou_timing (no result on this RTL: its run was still routing when the runs closed; -481.2 ps on the RTL before the registered legality table), cou_train_store (-659.0 ps, its lookup) and, before their last change, cou_drift and cou_qos_deficit miss setup on paths from input to output or with no budget under half-period port delays, with 0 DRC and hold met; cou_wbuf stopped on hold buffers and then congestion, cou_col_sched and a second cou_rdpath run did not finish, and cou_axi_port, cou_qos, cou_maint and cou_train were not run; the layouts of cou_rdpath, cou_train_store, cou_drift and cou_qos_deficit were checked with routed tree figures made after them |
| Netlist reset checks of cou_apb_cdc and cou_maint_port | failing check | o_reg_addr, o_reg_wdata and o_reg_write of cou_apb_cdc and o_ret_pass and o_ret_result of cou_maint_port come from payload registers that are not reset and are read only with their valid, and the check takes every output as a control output |
| Netlist checks of cou_rdpath and cou_cmd_arb | failing check | Icarus has no model of the fakeregfile_64x64 macros in the cou_rdpath netlist, and the cou_cmd_arb netlist cannot take the parameters that cou_hbmc_pc sets on its instance in the top-level build |
| Coverage gaps | unreachable cover points | PREA in phase 1 (named point and cross bin) and c_token_lost_reserve cannot occur by the specification's rules (dv/cov/gaps.txt) |
| Drift at three times the rate | limit | taps trail by up to 2.22 taps, above the two taps stated for one tap per 10 us |
| QoS service bound with debt | limit | proved only at reduced widths, and the top-level tests run with the age cap on |
| CI time | missed aim | 86.9 minutes against the aim of 30 with four layouts and a whole-design synthesis running beside it (36.9 on an idle machine for an earlier release), because the top-level suite holds long drift-round and share runs; under the 120-minute limit |
| make formal under load | limit | three proofs can pass the 720 s limit at a load above 40 |
| Row exactly-once liveness | bounded proof | fv_row_gen_live is a BMC of depth 48 |
| Admission model run time | limit | the admission run takes about 230 s of its 300 s limit with two verifier threads, and its three-entry run leaves out the steps between a row's choice and its start |
| Formal planted fault F15 | weakness | fv_qos does not catch client heads stopped at all times, because its harness assumes a watched client head is eligible |
| Planted faults of the row choice | weakness | no row of the table targets the aged-row token, block order or return-space gate |
| M56 | waived | the drift round's registered-lookup check survives the maint testbench |
| One-ID stream after a weight rewrite | weakness | eight bursts in flight hold the port at 0.317 and 0.314 against its target share of 0.500 |
| Background head waiting on its VBA | weakness | with QOS_AGE_CAP 0, rows of weighted ports on the VBA of a waiting background column head are not chosen while weighted heads stay eligible; not measured |
| Returned row choice | weakness | a returned choice is charged its round credit again when it is chosen again, and it gives up the aged-row token at the first choice |
| Refill and heads short of space | weakness | the deficit refill counts weighted heads that wait for queue space as wanting admission, where the specification's rule names eligible heads; not measured |
| APB bridge acknowledge | weakness | ack_r and its response have no reset, so they hold through a core reset; a value left from power-up is cleared by the flush after the first APB reset |
| background_stop seeds | weakness | a stop needs about 20,000 cycles of one draw of the delays, so the listed seeds are ones that stopped the earlier RTL, and the port-side check flags only gaps over 5,000 cycles |
| Device model during timing writes | weakness | for the few APB cycles of a timing write it accepts the lower of the old and new values |
| Column window held by work that cannot issue | weakness | the column window stays open up to 64 cycles, not measured beyond the suite |
| Refresh behind a stream of hits | specification | a batch waits for its cap under continuous hits, as specified |
| Refresh counter loads and timing writes | weakness | a timing write between a grant and its counter load is seen one cycle late |
| Interval counters and timing writes | weakness | a command granted in the cycle of a timing write counts its first cycle with the old value and later ones with the new, so it meets the smaller of the two |
| APB reset input to PREADY | specification | i_prst_n reaches o_pready through one gate because PREADY must be low in every cycle of an APB reset; routed, it misses setup by 84.8 ps WC with half the period on each APB port |
| APB transfer finished by the core as a core reset begins | specification | it can complete with OKAY in the first cycles of the reset, because the APB side sees the acknowledge fall a few cycles late |
| Scoreboard | weakness | reads in flight together on one block share one admission order |
| Drift checks in the testbench | weakness | the checks rebuild windows from the training windows, so eyes may not drift during training |
| Lead VBA of the column scheduler | weakness | its order holds only while the command arbiter grants its offers |
| Hit flags of the column scheduler | weakness | rely on one bank opening per cycle, checked in simulation only |
| Hot page with a large hit cap | weakness | a write miss waits 352 cycles at HIT_CAP 63 against 300 stated for 16 |
| Core reset between a WR and its data | specification | that block holds whatever the PHY drove |
| cou_timing write data-bus map | weakness | reads more than 128 tCK after their command block writes until their burst ends |
| Return space freed in ring order | weakness | free space can be below the specification's while beats of two IDs pass |
| Bound monitor (cou_bound_mon) | weakness | checks only the specification's cases, so many reads in mixed tests go unchecked |
| Urgent-write bound check | weakness | takes admission from inside the design, not from a port |
| Unstated terms of the specification | specification | the share tolerance is taken as relative, the 600-cycle wait runs from ARVALID to the first R beat, and no figure is given for the drain before training |
| Unit input-to-output paths | weakness | cou_qos_arb (the admission grant), cou_row_gen (admission into its offers), cou_cmd_arb (the pick), cou_train and cou_drift pass an input to an output unregistered, so their layouts cannot meet half-period port delays; the block timing of these paths is measured only by the whole-design run |
