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

@RESULTS@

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
| Implied precharge after RDA or WRA | latent | cou_timing ignores the write recovery of an earlier WR when it times the implied precharge; no RDA or WRA is issued in this release |
| cou_timing PREA and data-bus checks | stricter than needed | PREA waits for every bank's precharge conditions, and a burst must start after the previous one ends; both only cost cycles |
| Claim timing | weakness | A claim takes effect the cycle after its head is first held, so one admission of the other path can slip in |
| APB clock | limit | i_pclk must be no faster than i_clk; faster clocks were not tested. Removing any one of the bridge's three stale-acknowledge guards alone is not caught by the tests |
| Column scheduler size | weakness | About 20,500 flops per instance, half of them in full age matrices |
| Synthesis and layout | not run in CI | See Measured results for what was run |

