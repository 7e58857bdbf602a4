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
assertions on), `make elab` (Yosys structural check) and `make mutants-ci`
(the planted faults of the units whose tests pass). `.ci/run` installs what it
needs and calls it. `make model`, `make formal` and `make synth` run outside
CI; `make synth` needs FLOW_HOME set to the OpenROAD flow.

## Measured results

Every figure below names the make target that produced it. Simulation figures
are from the top-level suite (`make test-top`) unless a unit testbench is
named. They were measured on this release's RTL.

MEASURED_TABLE

## Known issues

Each line is a missed target, a failing test, a feature limit or a weakness
found by review, with its reason.

KNOWN_TABLE
