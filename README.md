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
| Shares at weights 8/4/2/2, all ports saturated with 64-byte reads, 100,000-cycle windows | each within 5% (read as 0.05 absolute) of 0.500/0.250/0.125/0.125 | window 0: 0.4930/0.2540/0.1264/0.1266, window 1: 0.4963/0.2514/0.1262/0.1261, at 1.44 to 1.46 beats per cycle | `make test-top` (shares_8422) |
| Read after B of a write to the same block | bounded (600 cycles used as the bound) | 44 cycles alone, 63 under read load (write_then_read); worst 146 under column load and 188 under row-hinted load (write_read_load) | `make test-top` |
| Miss to a bank held open by a hot page | bounded by the hit cap | worst 173 cycles at HIT_CAP 16 (bound stated in the test: 1281) | `make test-top` (hot_page) |
| Read waiting behind a write stream | urgent after WR_AGE_CAP | 1040 cycles at WR_AGE_CAP 1024, 216 at 200 | `make test-unit` (col_sched/wr_stream_read) |
| Row streaming utilization, refresh overhead, 600-cycle latency under row streams, training and drift | see requirements | not measured in this release (units not built) | |
| Top-level tests | all pass | 33 of 33 pass, none listed as known failures | `make test-top` |
| Unit testbenches | all pass | all pass except col_sched/hot_page_write, a listed known failure | `make test-unit` |
| Planted faults (31 rows, deliberate test bugs applied to copies) | every one caught | 31 of 31 killed on the first full run | `make mutants-ci` |
| Murphi ordering models | no error, every cover point reached | admission: 286,998 states in 68 s; column scheduler: 1,986,163 states in 85 s; each counterexample variant fails as expected | `make model` |
| SymbiYosys proofs | all proved | 5 of 6 pass (addr_map k-induction depth 20, firewall BMC 10, QoS bound BMC 22, column scheduler exactly-once BMC 10, timing with tWTR + tRTP >= tWR k-induction 16); the general timing proof fails on the implied-precharge fault listed below | `make formal` |
| Setup timing at 533 MHz, ASAP7 WC, before placement | no negative slack | every unit meets register to register (worst +214 ps, cou_wbuf). Port budgets of half a period are missed by cou_axi_port (in to reg, -16 ps), cou_qos_arb (in to reg -412 ps, reg to out -283 ps) and cou_col_sched (in to reg -197 ps). The full design did not finish synthesis | `make synth` |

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
| 600-cycle read latency while another port streams rows | not measured | Needs the row generator. The bound sum in doc/architecture.rst is 591 cycles, 9 cycles of margin |
| Read latency under a write stream | weakness | With the reset WR_AGE_CAP of 1024 a read can wait about 1040 cycles behind a write stream before it becomes urgent; the 600-cycle figure needs WR_AGE_CAP at most about 560 (col_sched/wr_stream_read measures 1040 at 1024 and 216 at 200) |
| hot_page_write (col_sched unit test) | failing test | A write miss to a bank held open by a stream of read hits waits until the hits stop, past the write age cap, because the hit cap counts only read misses in read mode |
| Read bandwidth at 8/4/2/2 | weakness | Shares meet the target, but total read bandwidth falls to about 1.45 beats per cycle (of 2), because a port offers a read burst on R once its first beat is back and then stalls beat by beat on the rest |
| Core reset between a WR and its data | specification | The write-data launch queue is reset with the core, so such a block holds whatever the PHY drove (specified as undefined) |
| Implied precharge after RDA or WRA | latent fault | cou_timing ignores the write recovery of an earlier WR when it times the implied precharge (the general timing proof fails on it when tWTR + tRTP < tWR); no RDA or WRA is issued in this release, and the reset values sit at the limit |
| QoS refill hold | weakness | A requester whose queue empties and refills every few dozen cycles can hold back the refill for long stretches (found by reasoning in the formal bound), so other heads then wait for the age cap |
| Formal properties as SVA | partly done | The interval reference runs as concurrent SVA in cou_timing and cou_cmd_arb; the checkers for cou_axi_port, cou_qos_arb and cou_col_sched are in dv/formal as bind modules and are not yet run in simulation. The proof that every accepted read returns once in ID order is not written |
| Timing port budgets | missed, first attempt | cou_axi_port AR/AW decode into the split queue (-16 ps), cou_qos_arb retire credit path (-412 ps) and grant to o_adm (-283 ps), cou_col_sched ready to row offer (-197 ps), all against half-period port budgets before placement |
| cou_timing PREA and data-bus checks | stricter than needed | PREA waits for every bank's precharge conditions, and a burst must start after the previous one ends; both only cost cycles |
| Claim timing | weakness | A claim takes effect the cycle after its head is first held, so one admission of the other path can slip in |
| APB clock | limit | i_pclk must be no faster than i_clk; faster clocks were not tested. Removing any one of the bridge's three stale-acknowledge guards alone is not caught by the tests |
| Column scheduler size | weakness | About 20,500 flops per instance, half of them in full age matrices |
| Synthesis and layout | not run in CI | `make synth` times units only; the full design did not finish synthesis, and `make pnr` is not set up |

