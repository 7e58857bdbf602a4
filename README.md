# Courante-HBMC

Courante-HBMC is a stacked-DRAM channel controller in SystemVerilog. It drives
one HBM-class channel of two pseudo-channels behind four 512-bit AXI4 ports,
with weighted admission between tenants, an FR-FCFS column scheduler, SECDED
over every 64-bit word and an APB register file. It ends at a decoded-command
PHY interface with two command phases per controller cycle. The target clock
is 533 MHz on ASAP7.

```
 AXI0..3 --> cou_axi_port x4 ----------------+         per pseudo-channel (x2)
   ^         (cou_addr_map, return buffer)   v
   |                      cou_qos_arb --> cou_col_sched --> cou_cmd_arb --> cou_phy_if --> PHY
   |                           ^ credits, pending  ^ ready       |  ^ exact check   |
   |                           +-------------------+------- cou_timing              |
   +---- return buffer <-- cou_rdpath (lane capture, SECDED) <--------------------+
                           cou_wbuf (write buffer, RMW merge, launch) --> cou_phy_if
 APB --> cou_apb_cdc --> cou_regs (timing table, QoS, partitions, ECC log, counters)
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
* Per-port write-buffer space in each pseudo-channel, so a port that withholds
  W data holds up only its own writes.
* QoS arbiter per pseudo-channel: deficit-weighted round robin in data beats,
  reservations, age cap with charging, weight 0 as background, live
  reweighting, bank exclusion with claims and the claim drop for training.
* Column scheduler per pseudo-channel: 64 read and 32 write entries, two-stage
  FR-FCFS selection, read-after-write, write-after-read and write-after-write
  ordering, watermark drains, urgent writes, a hit-run cap, and
  read-modify-write for every partially strobed word.
* Timing and bank-state tracker with every column-path interval, an exact
  re-check before issue, and two command phases per cycle.
* Data path: write launch at WL with phase and word mask, SECDED (72,64)
  encode and decode, poisoned check bits after an uncorrectable
  read-modify-write, per-lane read capture with realignment to RD_LAT and
  gate-error detection, error log, counters and interrupt.
* Recovery after a core reset alone: 320 quiet cycles, then PREA on both
  pseudo-channels.
* APB register file on its own clock with the full register map, per-port
  bandwidth and latency counters, and a C header (sw/cou_hbmc_regs.h).

The row command generator, refresh engine, training engine and drift tracker
are not in this release (see Known issues).

## Documents

| Document | Contents |
|---|---|
| doc/interface.rst | Ports, address map, transactions, ordering, DRAM interface, resets and register map |
| doc/architecture.rst | Microarchitecture by unit and the latency and refresh bounds |
| doc/design_review.rst | Review findings and the tests that cover them |
| doc/ordering_model.rst | The Murphi ordering models and their results |
| sw/cou_hbmc_regs.h | C register header |

## Running the tests

The test command is:

```
make ci
```

It runs `make lint` (Verilator -Wall and slang), `make test` (unit
testbenches and the top-level suite in Verilator with random initial state and
assertions on), `make elab` (Yosys structural check) and `make mutants-ci`
(the planted faults of the units whose tests pass). `.ci/run` installs what it
needs and calls it. `make model` runs the Murphi ordering models, outside CI.

## Measured results

Every figure below names the make target that produced it. Simulation figures
are from the top-level suite (`make test-top`) unless a unit testbench is
named. They were measured on this release's RTL.

| Target or check | Requirement | Measured | Make target |
|---|---|---|---|
| Shares at weights 8/4/2/2, all ports saturated with 64-byte reads, 100,000-cycle windows | each within 5% of its weight share (read as 5% of 0.500/0.250/0.125/0.125) | window 0: 0.4835/0.2580/0.1292/0.1292 (largest error 3.4% of the weight share), window 1: 0.5013/0.2496/0.1246/0.1246, at 1.54 beats per cycle | `make test-top` (shares_8422) |
| Four ports streaming 4 KB column reads, two per pseudo-channel, one VBA each | at least 90% of 2 beats per cycle (1.8), a target of the specification | 1.730 beats per cycle (0.865 RD commands per cycle per pseudo-channel); listed as a known failure | `make test-top` (read_stream_bw) |
| Read latency behind a write stream at the reset WR_AGE_CAP (256) | within 600 cycles (the requirements' figure used as the bound) | worst 349 and 377 cycles (seeds 11 and 12), 0 of 80 reads over 600 | `make test-top` (read_behind_write_stream) |
| Read after B of a write to the same block | bounded (600 cycles used as the bound) | 44 cycles alone, 96 under read load (write_then_read); worst 185 under column load and 189 under row-hinted load (write_read_load) | `make test-top` |
| Miss to a bank held open by a hot page | bounded by the hit cap | worst 173 cycles at HIT_CAP 16 (bound stated in the test: 1281), 149 at HIT_CAP 4 | `make test-top` (hot_page) |
| Write miss behind a stream of read hits | bounded by the write age cap and the hit cap | 258 cycles against the test's bound of 300 | `make test-unit` (col_sched/hot_page_write) |
| Row streaming utilization, refresh overhead, 600-cycle latency under row streams, training and drift | see requirements | not measured in this release (units not built) | |
| Top-level tests | all pass | 35 of 36 pass; read_stream_bw is a listed known failure | `make test-top` |
| Unit testbenches | all pass | 108 of 108 pass | `make test-unit` |
| Planted faults (31 rows, deliberate test bugs applied to copies) | every one caught | 31 of 31 killed | `make mutants-ci` |
| Murphi ordering models | no error, every cover point reached | admission: 286,998 states in 37 s; column scheduler: 2,020,001 states in 15 s; each counterexample variant fails as expected | `make model` |
| SymbiYosys proofs | all proved | 7 of 7 pass: addr_map k-induction 20, timing and timing with tWTR + tRTP >= tWR k-induction 16, firewall BMC 10, QoS service bound BMC 20, column scheduler exactly-once BMC 10, read order at the port BMC 14 (its RLAST time bound is not reached at that depth) | `make formal` |
| Setup timing at 533 MHz, ASAP7 WC, before placement, half-period port budgets | no negative slack | register to register met in every unit (worst +214 ps, cou_wbuf, which was not changed or rerun this release, like cou_rdpath and cou_regs). Port budgets: cou_axi_port +10.3 ps in to reg (met), cou_timing +38 ps reg to out (met), cou_qos_arb -88.3 ps in to reg (request bank bits through the grant into the credit flags), cou_col_sched -68.8 ps in to reg (ready vector to the column offer). The qos_arb figure was taken with a hold budget counter of 8 bits (now 11) and the col_sched figure before the bank-group preference in stage 2. The full design did not finish synthesis | `make synth` |

The details of the proofs are in doc/formal.rst and of the models in
doc/ordering_model.rst. `make model`, `make formal` and `make synth` run
outside CI; `make synth` needs FLOW_HOME set to the OpenROAD flow.

## Known issues

Each line is a feature not yet built, a missed target, a failing test or a
weakness found by review, with its reason.

| Item | Kind | Reason or figure |
|---|---|---|
| Row command generator | not built | RD_row and WR_row are classified and served as 64 column requests each; row-queue credits, exclusion and claims in the arbiter see no row traffic |
| Refresh engine | not built | No REFPB is issued. Tests that run past 32 x tREFIpb turn off the device model's refresh-deadline check (+NO_REFRESH_CHECK, only shares_8422) |
| Training engine and drift tracker | not built | The maintenance requester is idle; CTRL.train_start, DRIFT_PERIOD and DRIFT_BUDGET are stored only; the PHY control port is driven by PHY_CTL |
| Row streaming utilization (90%) and refresh overhead (3.7%) | not measured | Needs the row generator and refresh engine |
| Training and drift accuracy targets | not measured | Needs the training engine and drift tracker |
| 600-cycle read latency while another port streams rows | not measured, bound above target | Needs the row generator. The bound sum in doc/architecture.rst is 1,488 cycles, because the QoS arbiter may hold a refill for 1024 cycles in all between refills. A 128-cycle budget gives 592 cycles but only a 0.34 share for the weight-8 port at 8/4/2/2 (design review, verification finding 8) |
| read_stream_bw (top-level test) | failing test, first attempt | 1.730 beats per cycle against the 1.8 target. Each pseudo-channel issues 0.865 RD per cycle; during a row switch of one port's VBA the queue often holds no request of the other port's VBA, because admission fills it with one port at a time |
| Read bandwidth at 8/4/2/2 | weakness | Shares meet the target at about 1.54 beats per cycle (of 2). The weight-8 port is limited by its 32 outstanding 8-beat bursts at about 330 cycles of latency, and the refill hold keeps the other ports waiting while it catches up |
| QoS refill hold | weakness | A requester whose queue keeps running empty can hold each refill back for up to 1024 cycles, so other weighted heads can wait that long before the age cap admits them |
| Hot page with a large hit cap | weakness | The write-miss wait behind read hits grows with HIT_CAP: 352 cycles at HIT_CAP 63 against the 300-cycle bound that col_sched/hot_page_write states for the default of 16 |
| Core reset between a WR and its data | specification | The write-data launch queue is reset with the core, so such a block holds whatever the PHY drove (specified as undefined) |
| Formal proof limits | limit | The read-order proof covers two IDs and two-beat INCR bursts to depth 14, and its time bound K = 18 is not reached. The QoS service-bound assertion counts only with the age cap off, which only unit tests run. A copy of the arbiter with the unbudgeted refill hold was not shown to fail the service-bound proof within 30 minutes |
| Timing port budgets | missed after two attempts | cou_qos_arb in to reg -88.3 ps (was -412) and cou_col_sched in to reg -68.8 ps (was -197), against half-period port budgets before placement. cou_axi_port (+10.3 ps) and the qos_arb output path (+49.5 ps) now meet theirs |
| cou_timing write data-bus map | weakness | Reads whose burst lies more than 128 tCK after their command fall back to blocking writes until the burst ends; no test or proof reaches that case |
| Claim timing | weakness | A claim takes effect the cycle after its head is first held, so one admission of the other path can slip in |
| APB clock | limit | i_pclk must be no faster than i_clk; faster clocks were not tested. Removing any one of the bridge's three stale-acknowledge guards alone is not caught by the tests |
| Column scheduler size | weakness | 178,541 cells (23,205 um2) per instance in synthesis; an earlier count found about 20,500 flops, half of them in full age matrices |
| Column scheduler unit testbench | weakness | Its ready model lags cou_timing by one cycle, so no unit test sees the lost column slots that read_stream_bw found |
| Synthesis and layout | not run in CI | `make synth` times units only; the full design did not finish synthesis, and `make pnr` is not set up |
