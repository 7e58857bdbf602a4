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
 AXI0..3 --> cou_axi_port x4 --------------+          per pseudo-channel (x2)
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
  transfers, 32 outstanding read and 32 outstanding write bursts per port, R
  in AXI ID order from a 16 KB return buffer per port, B after WLAST and
  admission.
* Address mapper and firewall: pseudo-channel, virtual bank, bank, row and
  column decode, row and column classification, per-port partitions, the
  maintenance region and illegal bursts answered with SLVERR.
* Row requests: a 4 KB aligned burst with the row hint becomes one RD_row or
  WR_row. A row write with a partially strobed word is demoted to 64 column
  writes.
* QoS: one deficit per requester for the whole channel, charged by
  admissions on either pseudo-channel, weighted visits, no refill hold and no
  idle admission while an eligible head waits, reservations, age cap with
  charging, weight 0 as background, live reweighting, bank exclusion with
  claims, at most two row requests per VBA, and VBAs closed by refresh.
* Row command generator per pseudo-channel: four RD_row and four WR_row
  entries, the virtual-bank sequence (ACT A, ACT B, 64 alternating columns,
  auto-precharge last on each bank) timed from the actual activate times,
  sequences pipelined across VBAs, weighted choice of the next sequence, the
  four-state VBA model.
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
  periodic read and write eye probes with one-tap updates between bursts.
* Data path: write launch at WL with phase and word mask, SECDED (72,64),
  poisoned check bits after an uncorrectable read-modify-write, per-lane read
  capture, error log, counters and interrupt.
* APB register file on its own clock at any ratio to the core clock, with
  the full register map, refresh, drift and training status, per-port
  bandwidth and latency counters, and a C header (sw/cou_hbmc_regs.h).

## Documents

| Document | Contents |
|---|---|
| doc/interface.rst | Ports, address map, transactions, ordering, DRAM interface, refresh, training, resets and register map |
| doc/architecture.rst | Microarchitecture by unit, the latency and refresh bounds and the synthesis results |
| doc/design_review.rst | Review findings and the tests that cover them |
| doc/formal.rst | The SymbiYosys proofs and their results |
| doc/ordering_model.rst | The Murphi ordering models and their results |
| sw/cou_hbmc_regs.h | C register header |

## Running the tests

The test command is:

```
make ci
```

It runs `make lint` (Verilator -Wall and slang), `make test` (unit
testbenches and the top-level suite in Verilator with random initial state and
assertions on; the suite is built as four binaries, one per group of tests, in
parallel), `make elab` (Yosys structural check) and `make mutants-ci`
(the planted faults of the units whose tests pass). `.ci/run` installs what it
needs and calls it. `make model`, `make formal` and `make synth` run outside
CI; `make synth` needs FLOW_HOME set to the OpenROAD flow.

## Measured results

Every figure below names the make target that produced it. Simulation figures
are from the top-level suite (`make test-top`) unless a unit testbench is
named. They were measured on this release's RTL.

| Target or check | Requirement | Measured | Make target |
|---|---|---|---|
| Row streaming, 4 KB RD_row on both pseudo-channels, refresh on, reset timings | at least 90% data-bus utilization | 100.00% over 100,000 cycles (48 x tREFIpb, 96 REFPB) | `make test-top` (row_stream_refresh) |
| Refresh overhead: data-bus cycles lost with refresh on against the same stream with refresh off | at most 3.7% | 0.00% (100.00% on, 100.00% off), because a batch blocks one VBA while the stream runs on the others | `make test-top` (row_stream_refresh) |
| Row streaming, refresh off | reported | 100.00% over 40,000 cycles, 1,250 RD_row sequences | `make test-top` (row_stream_util) |
| Row streaming at odd timings (tRRDS 5, tRCDRD 17, tRREFD 11 tCK), refresh on | no break in the spacing | 100.00%, 0 of 1,250 sequences with a column gap | `make test-top` (row_stream_odd) |
| Requirements' row examples (AR 0x0004_2000, len 63, 64 B, ARUSER.row; AW/W likewise) | one RD_row or WR_row; 64 column requests with the hint clear or unaligned; demotion of a partially strobed WR_row | exactly one sequence at the PHY (two ACTs, 64 alternating columns, RDA/WRA last on each bank); the other forms as 64 column commands; data checked | `make test-top` (row_ar_example, row_aw_example) |
| 64-byte reads on a weight-2 port while another port streams rows on both pseudo-channels, rows to the reader's VBA included, refresh on at a cap of one batch | at most 600 cycles | worst 465, 436 and 456 cycles over three seeds, 0 of 377 reads over 600; no batch reached the cap in these runs (REF_FORCED 0) | `make test-top` (row_read_latency) |
| Bound sum for that wait | at most 600 cycles | 464 cycles (doc/architecture.rst, Bounds) | |
| Shares at 8/4/2/2, all ports saturated with 64-byte reads, 100,000-cycle windows | each within 5% of its weight share | window 0: 0.4435/0.2713/0.1426/0.1426 at 0.380 beats per cycle; missed (known issue) | `make test-top` (shares_8422) |
| Shares at 8/4/2/2, every port streaming RD_row | each within 5% of its weight share | 0.2502/0.2501/0.2499/0.2498 at 2.000 beats per cycle; missed (known issue) | `make test-top` (shares_8422_rows) |
| Shares at 8/4/2/2, half RD_row and half 64-byte reads | each within 5% of its weight share | 0.2837/0.2360/0.2278/0.2525 at 1.618 beats per cycle; missed (known issue) | `make test-top` (shares_8422_mix) |
| Four ports streaming 4 KB column reads, two per pseudo-channel | at least 1.8 beats per cycle, a target of the specification | 1.587 beats per cycle; missed (known issue) | `make test-top` (read_stream_bw) |
| Refresh at its cap while column hits keep a bank open | batch within the stated bound (179 cycles), no deadlock | second REFPB at most 4 cycles after the batch was forced | `make test-top` (refresh_cap_hits) |
| Refresh after a core reset alone, REFPB just before the reset | every bank keeps tRFCpb, every VBA refreshed before admission | 2 resets, intervals checked by the device model, sweep before the first client command | `make test-top` (refresh_core_reset) |
| Refresh never postponed past its cap | proved | unbounded proof (abc pdr) at small sizes, 29 s | `make formal` (fv_refresh) |
| Training, every bit centered | within one tap of the model's true eye center, 20 seeds | worst 0.99 taps for read and for write eyes over 20 seeds; 18 of 20 seeds pass in all, 2 fail an end-of-test check on a drift probe still in flight (known issue) | `make test-top` (train_center) |
| Training time | bounded and stated (160,000 cycles) | 139,633 cycles (seed 1); 144,567 to 144,722 in the unit testbench | `make test-top` (train_center), `make test-unit` (maint) |
| Drift tracking at one tap per 10 us under client traffic | within two taps, zero data errors, at most 1% of data-bus cycles | unit testbench: worst 1 tap, 0 errors, 0.225% over 24 taps of drift; top level: see known issues | `make test-unit` (maint), `make test-top` (train_drift) |
| Main-tap updates only between bursts, one tap at most | proved | unbounded proof (abc pdr) at small sizes | `make formal` (fv_drift) |
| Top-level tests | all pass | 89 runs of 52 tests: 56 pass, 18 of the 20 train_center seeds pass while the test is listed, and 15 runs of 13 listed tests fail (Known issues) | `make test-top` |
| Unit testbenches | all pass | 196 of 196 runs pass over nine unit testbenches | `make test-unit` |
| Planted faults (51 rows, deliberate test bugs applied to copies, in every unit whose tests pass) | every one caught, at most two waived | 50 killed; 1 waived (M37, the reset value of a register that is always loaded before use), proved equivalent by a k-induction miter (dv/mutants/equiv.sh) | `make mutants-ci` |
| SymbiYosys proofs | all proved | 10 scripts pass as listed in doc/formal.rst: timing and timing with tWTR + tRTP >= tWR by k-induction 16, including row-path commands; service bound over both arbiters BMC 26; column scheduler exactly-once BMC 10; firewall BMC 10; read order BMC 14; refresh cap and drift updates unbounded; address map not rerun | `make formal` |
| Whole-design synthesis, ASAP7, hierarchical | finishes | 853,487 cells, 120,767 flops, 114,119 um2 of standard cells and 138 RAM macros (37,150 um2); Yosys 49 min, OpenSTA 19 min; run before the column scheduler size cut | `make synth` (top cou_hbmc) |
| Setup timing at 533 MHz, ASAP7 WC, before placement | no negative slack | register to register -46.5 ps (394 endpoints, all in cou_timing through cou_cmd_arb); input to register +2.8 ps; register to output +234.0 ps; input to output -658.9 ps (i_axi_arlen to o_axi_arready) and -96.9 ps (i_apb_psel to o_apb_pready). The earlier unit input misses of cou_qos_arb and cou_col_sched are met in the whole design (+228.2 and +164.7 ps) | `make synth` (top cou_hbmc) |
| Column scheduler size | reduce | 181,472 to 140,504 cells, 21,292 to 13,596 flops, 23,503.8 to 18,233.6 um2 per instance, register to register +140.3 ps | `make synth` (top cou_col_sched) |
| Murphi ordering models | no error, every cover point reached | admission: 286,998 states in 62 s with the refresh block off; the variant with the refresh block on was undecided after 5 minutes; column scheduler: unchanged, 2,020,001 states | `make model` |

## Known issues

Each line is a missed target, a failing test, a feature limit or a weakness
found by review, with its reason.

| Item | Kind | Reason or figure |
|---|---|---|
| PC0 stall under write streams (read_behind_write_stream) | failing test, regression | While three ports stream writes, row-hinted bursts among them, PC0 issues no command for about 16,000 cycles (seed 12, cycles 5130 to 21361), so a 64-byte read gets no R beat within 5,000 cycles. The test passed before the row path and refresh were wired in; the cause is not yet found |
| Column shares at 8/4/2/2 (shares_8422) | failing test, regression | 0.380 beats per cycle and port 0 at 0.4435 in window 0; before the row path and refresh were wired in, the same arbiter measured 1.977 beats per cycle and shares within tolerance |
| Read after write under row load (write_read_load) | failing test, regression | Up to 1,246 cycles against the test's 600 |
| Write drain after B (full_queues) | failing test, regression | A write reaches the device 513 cycles after its B, against the test's 512 |
| Row-stream shares at 8/4/2/2 (shares_8422_rows, shares_8422_mix) | failing tests, first attempt | Every port gets about 0.25 with all ports streaming RD_row, and the mix misses as well. Each port has return space for two row reads per pseudo-channel, so the weight-8 port cannot keep more rows queued than the others; the weighted choice of the next sequence does not make up for it |
| Weight rewrite with rows queued (weight_rewrite_rows) | failing test | Port 2's share after its weight rose from 1 to 8 is 0.2494 against more than 0.2507 |
| Four-port column streaming (read_stream_bw) | failing test, second attempt | 1.587 beats per cycle against 1.8 (was 1.730) |
| Drift tracking at the top level (train_drift, train_drift_write, train_drift_collide, train_drift_fast) | failing tests | With the required drift of one tap per 10 us, tracking falls more than two taps behind the model's eye centre on some bits, for read and write eyes, and a client read later returns wrong data. train_drift_collide ends with a probe still in flight at the end check. At three times the rate (train_drift_fast) client reads return wrong data. Updates no longer land during a burst: the tracker holds its in-flight inputs one cycle past each launch and capture |
| End of the training test (train_center) | failing test | Seeds 13 and 16 end with a drift probe's read data still at the PHY when the end-of-test check runs. Every bit is within one tap on all 20 seeds |
| Read latency beside row streams with a forced batch | not reached | row_read_latency runs at a cap of one batch, but no batch was forced in its three seeds, so the forced-batch term of the bound sum is not measured |
| Setup timing, register to register | missed, first whole-design attempt | -46.5 ps on 394 endpoints in cou_timing, through the flattened cou_cmd_arb and back (make synth, top cou_hbmc) |
| Setup timing, input to output | missed, first whole-design attempt | i_axi_arlen to o_axi_arready -658.9 ps and i_apb_psel to o_apb_pready -96.9 ps: AR/AW and PREADY depend combinationally on the request |
| Whole design with the smaller column scheduler | not run | The whole-design figures were taken before the column scheduler size cut |
| QoS service bound proof | limit | fv_qos checks only waits that start right after reset, and assumes the watched requester has no head on the other pseudo-channel |
| Per-VBA row limit in the arbiter's unit testbench | limit | The testbench ties the row generator's full flags low, so only the one-cycle hold after a row admission is checked there; the limit itself is checked by the row queue's assertion in every top-level test |
| Drift in-flight granularity | weakness | Main-tap updates wait for every burst of the pseudo-channel, not only bursts on the byte, and hold client admission on that pseudo-channel for about 5% of cycles under load (unit testbench) |
| Hit flags of the column scheduler | weakness | Queued hit flags change only when a bank opens or closes, which relies on at most one bank opening per cycle; an assertion checks it in simulation only |
| Hot page with a large hit cap | weakness | The write-miss wait behind read hits grows with HIT_CAP: 352 cycles at HIT_CAP 63 against the 300-cycle bound that col_sched/hot_page_write states for the default of 16 |
| Core reset between a WR and its data | specification | The write-data launch queue is reset with the core, so such a block holds whatever the PHY drove (specified as undefined) |
| cou_timing write data-bus map | weakness | Reads whose burst lies more than 128 tCK after their command fall back to blocking writes until the burst ends; no test or proof reaches that case |
| Claim timing | weakness | A claim takes effect the cycle after its head is first held, so one admission of the other path can slip in |
| Top-level build time | weakness | One coroutine of about 107,000 lines holds every top-level test task, and its C++ compile takes about 17 minutes on one core |
| Layout | not run | `make pnr` is not set up |
