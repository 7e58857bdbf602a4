.. ============================================================================
.. formal.rst : SymbiYosys proofs of Courante-HBMC
.. ============================================================================

######################
Formal proofs
######################

.. sectnum::


Eight properties of Courante-HBMC are checked with SymbiYosys on single units
at small sizes. Every command issued to the DRAM meets every programmed
interval. The firewall keeps client requests inside their partitions. A
weighted requester is admitted within a stated bound. Every admitted column
request is issued once and is not lost, and every admitted row request is
issued as one whole sequence and retired once. Row progress within a stated
bound is checked to a bounded depth only. Every accepted read returns its data once and in AXI ID order at the
port. Refresh is never postponed past its cap, and the drift tracker moves a
main tap only between bursts. Each proof is a harness module
``dv/formal/fv_<name>.sv`` with one or more scripts
``dv/formal/fv_<name>.sby``. The harness drives the unit's inputs freely
within the assumptions listed for it, and checks the property with immediate
assertions in always blocks, because that is the form Yosys reads in full.
The same property is written as concurrent SVA for Verilator (section
`Concurrent assertions`_).

A proof runs at a reduced size where the full size does not finish within
the time limit of ``make formal``. The size is set by the script, either as
a parameter of the harness or as a copy of a package or unit with one
constant changed, which the script makes with ``sed`` and checks with
``grep`` before reading the sources, so a renamed constant stops the proof
instead of leaving it at full size.


Running the proofs
==================

``make formal`` calls ``dv/formal/run.sh BUILD``, which runs every script
``dv/formal/fv_*.sby`` and prints one line per script with its result, its
engine and depth and its wall-clock time. Scripts named on the command line
after ``BUILD`` are run alone. The longest proofs are started first, and the
others fill the free jobs behind them. The settings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 24 16 60

   * - Variable
     - Default
     - Effect
   * - FORMAL_JOBS
     - 3 in ``make``, nproc in ``run.sh``
     - Proofs run at the same time
   * - FORMAL_TIMEOUT
     - 720
     - Wall-clock limit of one proof in seconds. A proof stopped by the
       limit fails
   * - FORMAL_LIMIT
     - 3600
     - Wall-clock limit of the whole ``make formal`` run in seconds

Only a PASS in the summary of SymbiYosys counts. A failed property, an
undecided or stopped proof, an unreached cover point, a missing tool and a
log without a result each fail the target, and ``run.sh`` then exits with a
nonzero status. ``make formal`` is not ready to join CI. Every proof
passes when run through ``run.sh`` three at a time (section `Results`_),
but a full ``make formal`` with FORMAL_JOBS=3 at a load average of about
46 on 8 cores stopped three proofs at the 720 s limit (section `Results`_).


Results
=======

The proofs and their results for this release are listed below. A bounded
proof (BMC) holds for every trace of its depth from reset, counted in
controller cycles. A k-induction or PDR proof holds for every reachable
state at its size. The times are those of one run of each proof through
``dv/formal/run.sh``, in two runs side by side with one and two jobs, so
three proofs at a time, next to a top-level Verilator build and the jobs of
other users, at a load average of 23 to 38 on 8 cores. ``fv_drift`` and
``fv_drift_cover`` were run alone, one job each, on the RTL with the drift
commit. The wall-clock times are therefore three to five
times the process times, which SymbiYosys reports beside them.

.. list-table::
   :header-rows: 1
   :widths: 13 12 22 21 10 8 7 7

   * - Proof
     - Unit
     - Property
     - Size
     - Engine
     - Depth
     - Result
     - Time wall / process (s)
   * - fv_timing
     - cou_timing, cou_cmd_arb
     - No command of either path violates a programmed interval or the
       owning path of its bank
     - All banks. Intervals 1 to 4 tCK, tRFCpb 1 to 8, WL 6 to 8, RL 2 to
       10, reset recovery 8 cycles
     - smtbmc bitwuzla
     - k-induction 12
     - Pass
     - 323 / 111
   * - fv_timing_rtp
     - cou_timing, cou_cmd_arb
     - As fv_timing, with tWTR + tRTP >= tWR
     - As fv_timing
     - smtbmc bitwuzla
     - k-induction 12
     - Pass
     - 314 / 107
   * - fv_addr_map
     - cou_addr_map
     - Every beat of an accepted burst is inside the partition
     - Full, any burst
     - smtbmc yices
     - k-induction 20
     - Pass
     - 9 / 2
   * - fv_firewall
     - cou_axi_port
     - No queued request is outside the partition or in the maintenance
       region
     - Full port
     - abc bmc3
     - BMC 10
     - Pass
     - 254 / 54
   * - fv_qos
     - cou_qos
     - A weighted column head is admitted within N(B) (section `Weighted
       service bound`_), waits that start at arming
     - Five requesters, two pseudo-channels, deficit cap 1, weights and
       quantum up to 2, age cap off, 7-bit deficits, 2-bit weights and
       quantum, 1-bit head ages
     - abc bmc3
     - BMC 30
     - Pass
     - 421 / 127
   * - fv_qos_any
     - cou_qos
     - As fv_qos, for a wait that starts in any reachable state
     - As fv_qos
     - smtbmc yices
     - k-induction 4
     - Pass
     - 51 / 11
   * - fv_qos_any_small
     - cou_qos
     - As fv_qos_any
     - As fv_qos_any, heads reduced to kind and bank on two VBAs
     - smtbmc yices
     - k-induction 4
     - Pass
     - 43 / 9
   * - fv_col_sched
     - cou_col_sched
     - An admitted request is issued at most once and is held until then
     - 8 read and 4 write entries
     - abc bmc3
     - BMC 10
     - Pass
     - 502 / 106
   * - fv_row_gen
     - cou_row_gen, cou_row_gen_queue
     - Every admitted row request is issued as one sequence of 64
       columns and retired once, and every choice keeps the choice rules
     - Full, four RD_row and four WR_row entries
     - smtbmc bitwuzla
     - k-induction 2
     - Pass
     - 96 / 19
   * - fv_row_gen_small
     - cou_row_gen, cou_row_gen_queue
     - As fv_row_gen
     - As fv_row_gen, 8-column sequences
     - smtbmc bitwuzla
     - k-induction 2
     - Pass
     - 87 / 19
   * - fv_row_gen_live
     - cou_row_gen, cou_row_gen_queue
     - With a fair environment, a VBA with row requests finishes a
       sequence within 255 cycles, in two steps
     - Two RD_row and two WR_row entries, 4 columns, three VBAs, two
       requesters, weights of two bits, ROW_AGE up to 3, intervals up to
       2 tCK
     - abc bmc3
     - BMC 48
     - Pass
     - 101 / 30
   * - fv_row_gen_live_inv
     - cou_row_gen, cou_row_gen_queue
     - The invariants that fv_row_gen_live assumes
     - As fv_row_gen_live, environment free
     - smtbmc bitwuzla
     - k-induction 2
     - Pass
     - 34 / 10
   * - fv_axi_rd_order
     - cou_axi_port
     - Every accepted read returns its data once, in AXI ID order
     - IDs 0 and 1, two INCR bursts of up to two beats, eight data bits
     - abc bmc3
     - BMC 14
     - Pass
     - 388 / 104
   * - fv_refresh
     - cou_refresh
     - No more than cap + 1 batches are owed, REFPB go in round-robin
       order, and tRREFD and tRFCpb are kept exactly
     - T_REFIPB 16 cycles, tRREFD 1 to 3, tRFCpb 1 to 7 tCK
     - abc pdr
     - Unbounded
     - Pass
     - 276 / 82
   * - fv_drift
     - cou_drift
     - A commit finds no burst in its data cycle, and a main tap moves by
       one tap at most per commit
     - One bit per pseudo-channel, commit lead 5, latencies up to 7 tCK,
       period up to 4, budget up to 32
     - abc pdr
     - Unbounded
     - Pass
     - 417 / 412
   * - fv_drift_cover
     - cou_drift
     - Commits on both pseudo-channels are reachable
     - As fv_drift
     - smtbmc yices, cover
     - Cover 50
     - Pass
     - 23 / 22

The times of the four row generator proofs were measured on an earlier form
of ``fv_row_gen``, before its choice rules (section `Row command
generator`_) were written. The current form passed in the last CI run of
the Courante-HBMC measured results, which gives no time per proof.

Three proofs were reduced for this release so that each decides well
inside the limit of ``make formal`` on a loaded machine. ``fv_qos`` runs on
the reduced package of ``fv_qos_any`` (section `Weighted service bound`_),
``fv_col_sched`` on a copy of the package with 8 read and
4 write entries, and ``fv_row_gen_live`` is a bounded check at three VBAs
(section `Row command generator`_). At full size ``fv_qos`` passed in 531 s
of wall-clock time and 299 s of process time, and ``fv_col_sched`` in 365 s
and 208 s, each run three at a time on the same machine.

One full ``make formal`` was started with FORMAL_JOBS=3 at a load average
of 43 to 46 on 8 cores, beside a top-level Verilator build of its own and
the jobs of other users. Its results are listed below. ``fv_timing`` and
``fv_timing_rtp`` started together and ran their base case and induction
step at once, four solvers, and both were stopped by the 720 s limit, as
was ``fv_col_sched``. The run had then failed, and it was stopped after
about 26 minutes with ``fv_axi_rd_order`` and ``fv_refresh`` still
running, so no wall time of a whole run was measured. ``run.sh`` now starts
the two timing proofs apart. No full run was made after that change.

.. list-table::
   :header-rows: 1
   :widths: 30 20 30 20

   * - Proof
     - Result
     - Limit
     - Wall time (s)
   * - fv_qos
     - Pass
     - 720
     - 480
   * - fv_timing
     - Fail, stopped
     - 720
     - 733
   * - fv_timing_rtp
     - Fail, stopped
     - 720
     - 733
   * - fv_col_sched
     - Fail, stopped
     - 720
     - 803
   * - fv_axi_rd_order, fv_refresh
     - Not finished when the run was stopped
     - 720
     - None
   * - Other proofs
     - Not started
     - 720
     - None

The process times of section `Results`_ sum to about 900 s for the sixteen
proofs, so three jobs need about 300 s each of processor time. On this
machine the wall time was three to seven times the process time,
depending on the load, so whether the whole target fits 25 minutes depends
on the load more than on the proofs.


Command timing
==============

Property
--------

Every command granted by the command arbiter meets the rules of the
Courante-HBMC interface specification, section "Command timing", against all
commands granted before it. A reference checker in the harness keeps, for
one watched bank, one watched bank group and the pseudo-channel, the distance
in tCK from the last command of each kind, and checks each granted command
in phase order:

* ACT to RD (tRCDRD) and to WR (tRCDWR), ACT to PRE (tRAS), PRE to ACT (tRP),
  ACT to ACT on the bank (tRC), RD to PRE (tRTP), WR to PRE (WL + 2 + tWR),
  REFPB to any command on the bank (tRFCpb),
* the implied precharge of RDA and WRA, so that the next ACT waits tRP after
  the latest of the auto-precharge, ACT + tRAS and the write recovery of
  earlier writes,
* bank state: ACT and REFPB to a closed bank, RD, WR and PRE to an open one,
  PREA with the precharge conditions of every open bank and of every bank
  closed by RDA or WRA whose implied precharge is still to come, MRS with
  every bank idle,
* ACT to ACT in the bank group (tRRDL) and on any other bank (tRRDS), four
  ACTs within tFAW,
* column to column in the bank group (tCCDL) and in the pseudo-channel
  (tCCDS), RD to WR (tRTW), WR to RD (WL + 2 + tWTR), REFPB to REFPB
  (tRREFD),
* the data bus, as a map of busy tCK slots, with a read burst at
  [ts + RL, ts + RL + 2) and a write burst at [ts + WL, ts + WL + 2),
* at most one column and one row-class command per cycle, never to the same
  bank, and no PREA or MRS beside a column command,
* the owning path: the row path issues only ACT and column commands, a
  column command to the watched bank comes from the path that issued its
  ACT, and only the column path precharges, its own banks only,
* no column command of the column path while a row sequence runs.

The row path's commands are the same kinds as the column path's and go
through the same check, so the harness offers ACT and columns of the row
generator, REFPB of the refresh engine and MRS freely beside the column
path's offers, with any sequence and first-column flags.

The watched bank and group are free constants, so the proof covers every
bank. tRRDL and tRRDS are checked between different banks only, because two
ACTs to one bank are spaced by tRC.

Harness and assumptions
-----------------------

The harness ``fv_timing`` instantiates ``cou_timing`` and ``cou_cmd_arb`` as
they are connected in ``cou_hbmc_pc``, except that the column holds of the
drift tracker are left open (section `Harness connections`_). The
assumptions are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Input
     - Assumption
   * - Reset
     - Asserted in the first cycle only
   * - Column and row offers
     - Free every cycle, any kind, bank, row and column, for the column
       path, the row generator, the refresh engine and MRS
   * - Sequence flags and sweep
     - Free every cycle
   * - Timing registers
     - Constant. Every interval from 1 to 4 tCK, tRFCpb from 1 to 8, WL
       from 6 to 8 and RL from 2 to 10
   * - Reset recovery
     - 8 cycles (RECOVERY_CYCLES of a package copy), 320 at full size
   * - Watched bank and group
     - Free constants
   * - tWTR + tRTP
     - At least tWR, in ``fv_timing_rtp`` only

The ranges are smaller than the reset values so that every interval ends
within the induction depth of 12 cycles (24 tCK). The reference distances
saturate at 63 tCK, above the longest rule (WL + 2 + tWR + tRP = 18 tCK).
The reset recovery is cut so that a BMC from reset reaches commands within
a short run, which the planted faults need. The proof itself does not depend
on it, because the induction starts from any state.
The harness also asserts that the tracker and the reference agree on whether
the watched bank is open and, while it is open, on its owning path, which the
induction needs because a bank can stay open indefinitely.

Result
------

Both proofs hold by k-induction at depth 12 at the size above, which is
smaller than the size of the previous release (intervals up to 8 tCK,
tRFCpb up to 16, WL up to 10, RL up to 14, full reset recovery, depth 16).
At the earlier size ``fv_timing`` passed again on this release's RTL in
1,019 s of wall-clock time and 345 s of process time, run alone with
``sby``. At the new size it passed in 557 s and 122 s in a run alone with
``sby`` on the script that ``make formal`` runs, and ``fv_timing_rtp`` as
listed in section `Results`_. The reduced ranges still hold the case below,
which the earlier size found.
``cou_timing`` holds every ACT, REFPB and MRS to a bank until tRP
after the bank's latest RD or WR precharge condition, which covers the
implied precharge of RDA and WRA. An earlier version timed the implied
precharge of an RDA from the RDA alone, and the induction step of
``fv_timing`` found a WR, an RDA and then an ACT to one bank before the write
recovery of the WR had run (WL 7, tWR 4, tWTR 1, tRTP 2, tRP 4: WR at tCK
654, RDA at 664, ACT granted at 670 where 671 was required). WR to RD spacing
hides the case unless tWTR + tRTP < tWR, which is why ``fv_timing_rtp``
assumes tWTR + tRTP >= tWR. The unit test ``timing/rda_after_wr`` drives the
same case in simulation.


Firewall
========

Property
--------

No request leaves a client port's request queue (``o_req_valid``) for a
pseudo-channel outside the port's mask or a bank outside its range, and no
request for the maintenance region leaves a client port. A row request must
have both banks of its VBA in range. The property is proved in two parts.

* ``fv_addr_map`` takes any burst and any beat of it, computes the beat's
  address as AXI4 defines it, independently of the RTL, and proves that when
  ``cou_addr_map`` accepts the burst the beat lies in the burst's 4 KB block,
  in the mask, in the bank range and outside the maintenance region. This
  holds for every burst, so the proof is complete for the decision.
* ``fv_firewall`` runs the whole port (``cou_axi_port`` with its read and
  write sides, splitters and queues) and checks the property at the queue
  outputs.

Harness and assumptions
-----------------------

``fv_firewall`` connects every port input freely, with the assumptions
below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Input
     - Assumption
   * - Reset
     - Asserted in the first cycle only
   * - Partition
     - Free constant
   * - AR and AW
     - Free, held with their payload while valid and not ready
   * - W, R ready, B ready
     - Free
   * - Queue grants
     - Only for a valid head
   * - Return-buffer writes
     - Only for a read piece that has left the queue and has not yet
       returned
   * - Write-buffer ready and slot release
     - Free


Result
------

``fv_addr_map`` passes by k-induction at depth 20 in 4 s. It has no state,
so it holds for every burst and partition. ``fv_firewall`` holds to a BMC depth of 10
cycles. A read burst accepted in cycle 1 reaches the queue output in cycle 4,
so the depth covers the first pieces of read and write bursts but not the
later pieces of long ones.


Weighted service bound
======================

Property and bound
------------------

The deficit rules are those of the Courante-HBMC interface specification,
section "Quality of service". Each requester has one deficit for the whole
channel, charged by admissions on both pseudo-channels, so the two arbiters
of ``cou_qos`` and the shared ``cou_qos_deficit`` are proved together. A
weighted requester whose column head stays valid on one pseudo-channel, with
no head of its own on the other, is admitted within N(B) cycles. For a
deficit cap D below the row cost of 64

   N(B) = N + (4D + 1) x ceil(B / A)

   N = 4 x (D + 2W) + 2

and for a cap of 64 or more

   N(B) = 4 x (2D + 2W) + 2 + (4D + 1) x ceil(B / A) + S

D is the deficit cap (QOS_DEFICIT_CAP) and W the largest weight. B is the
debt of the waiting requester when the wait starts (minus its deficit, or 0
when the deficit is not negative), and A is the amount one refill adds to
its deficit, its own weight times the quantum or D if that is smaller. S is
the number of cycles of the wait in which a requester admitted a row request
in the 4 cycles before it and still has a deficit of at least 64 (the row
hold of the interface specification, section "Quality of service").
With no debt and a cap below 64 the bound is N. The proof checks the first
form at the small values of the next section, with D = 1 and W = 2 (the
largest weight the harness allows), where N is 22, A is 1 and N(B) is
22 + 5B. No proof covers either form at larger values. The harness takes W
as 2 whatever the weights, while the concurrent assertion takes the largest
weight configured. Where every weight is 1 the proof therefore checks a
bound 8 cycles looser than the assertion does. A run of ``fv_qos`` with W
taken from the configuration reached depth 26 of 30 without a
counterexample in 2,238 s and was stopped before completing, so it is not
a result and the harness was left unchanged.

Caps below the row cost
~~~~~~~~~~~~~~~~~~~~~~~

The debt term follows from the arbiter rules as below, for an age cap of 0,
queue space for every head and D below 64. It was derived from the rules,
not fitted to the counterexamples of section `Waits from any reachable
state`_.

1. While the waiting requester is not covered (deficit below 1), only a
   refill raises its deficit, because its one head is not granted. It needs
   ceil((B + 1) / A) refills to be covered, which is at most 1 + ceil(B / A).
2. A refill happens in every cycle in which no weighted head on either
   pseudo-channel is eligible and covered. With D below 64 no row head is
   ever covered, so an eligible covered head is a column head with nothing
   to wait for, and its pseudo-channel admits a covered head in that cycle.
   Every other requester starts a stretch between refills at a deficit of
   at most D, and each of its covered admissions costs at least 1, so it is
   admitted covered in at most D cycles of the stretch. With four other
   requesters a refill comes at least once every 4D + 1 cycles.
3. Once covered, the waiting head stays covered and is ready in every cycle.
   The turn then only moves forward to it, and each requester ahead of it
   takes at most its weight of admissions, which is at most 4W cycles.

The wait is therefore at most (4D + 1) x (1 + ceil(B / A)) + 4W cycles,
which is no more than N(B). An uncovered requester is admitted only in a
cycle in which no head of its pseudo-channel is covered and the turn
reaches it, and covered requesters admitted between refills can move the
turn past it before every such cycle. The debt term is therefore needed,
and the trace in the result below shows a requester with a deficit of -64
waiting while the others are served.

Caps of 64 and more
~~~~~~~~~~~~~~~~~~~

From a cap of 64 a row head can be covered, and a row admission holds the
refill back for the next 4 cycles while its requester's deficit still
covers a row (the row hold). Under the same assumptions the three steps
change as follows.

1. Unchanged.
2. In a cycle without a refill some weighted head is eligible and covered,
   or a row hold is running. With queue space for every head, the turn
   holder can be admitted, so a covered head is admitted in every cycle
   that is not a row hold. Each covered row admission costs 64, so one
   requester adds at most 4 x (1 + D / 64) cycles of row hold to a stretch
   between refills. Those cycles are S.
3. Once covered, the waiting column head can be admitted in every cycle.
   No refill comes while it is covered, so at most 4D admissions of other
   requesters go first.

The wait is therefore at most (4D + 1) x (1 + ceil(B / A)) + S + 4D cycles,
which is no more than N(B). Below a cap of 64 no row head is covered and no
deficit covers a row, so S is 0 there.

The simulation assertion ``a_served_in_bound`` in ``cou_qos`` (section
`Concurrent assertions`_) checks N(B) in both forms with S taken as 0,
which is stricter than the bound, and it holds in every top-level test.

Harness and assumptions
-----------------------

The harness ``fv_qos`` drives ``cou_qos`` with free requester heads, retires
and pending vectors on both pseudo-channels. A free input arms the watched
requester, and from then on a counter in the harness counts the cycles in
which the watched head on pseudo-channel 0 is valid and not granted. The
debt B is read from the deficit of ``cou_qos_deficit`` in the first cycle of
the wait and held for the rest of it. The counter saturates well above the
largest N(B) of the configurations allowed. The assumptions are listed
below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Input
     - Assumption
   * - Reset
     - Asserted in the first cycle only
   * - Configuration
     - Constant. Every weight 0 to 2, the watched requester's weight nonzero,
       quantum 1 to 2, deficit cap 1. The age cap is tied to 0
   * - Admission enable, training
     - Admission enabled, training inactive
   * - Every head
     - Stays valid and unchanged until granted, as a queue head does
   * - Watched requester
     - From arming on, a column head on pseudo-channel 0 of the eligible
       class (not held by the row path, block order, the aged-row token or
       a refresh block), and no head on pseudo-channel 1
   * - Queue space
     - From arming on, every head on both pseudo-channels has queue space
   * - Row retires
     - Only for row entries in use
   * - VBA states, token, row entries, VBA blocks, column retires
     - Free every cycle

Because queue space is assumed for every head, the credit signals
``space_ok``, ``in_use`` and ``resv_ok`` of both arbiters are cut into free
inputs before the proof (Yosys ``expose -cut``), which removes the credit
counters from it. Other heads are otherwise free, so they may be rows, held
by a refresh block, the row path's ownership of their VBA, block order or
the aged-row token, or of weight 0.

Result
------

The bound N(B) holds to a BMC depth of 30 cycles (``abc bmc3``, section
`Results`_). The proof runs on the reduced package of ``fv_qos_any``
(section `Waits from any reachable state`_), with 7-bit deficits, 2-bit
weights and quantum and 1-bit head ages, which the script makes and checks
before reading the sources. The weights, quantum and cap of the harness fit
these widths. The deficit floor is -128 instead of -65,536, so a requester
that takes more than two rows of debt is held at the floor, and waits with
a larger debt are not covered. At full width the
proof took 531 s of wall-clock time and 299 s of process time, run three
at a time on a loaded machine, and 244 s and 116 s at the reduced width in
the same conditions. The watched head can be armed in cycle 1 at the earliest and is counted from
cycle 2, so every wait that starts at arming is followed for up to 28
cycles, past N = 22 for a requester without debt.

The bound N without the debt term fails at depth 28, at step 26, in an
earlier run of the harness before the debt term was added. All weights are
2, the quantum is 1 and the deficit cap is 1, so N is 22. In cycle 1, before
arming, the watched requester 1 has a row admitted on one pseudo-channel and
a column request on the other while it is uncovered, which leaves its deficit
at -65. It is armed in cycle 2, and its column head on pseudo-channel 0 has
waited 23 cycles at step 26. With B = 65 the corrected bound for that wait
is 22 + 5 x 65 = 347 cycles.

A copy of the current harness with the debt term multiplied by 0, which
checks N alone, was run once outside ``make formal`` (``abc bmc3``, depth
28). It fails at step 26 in 765 s, so the assertion is reached by real
waits. In that trace the watched requester 1 has a row admitted while
uncovered in cycle 1 and starts its wait in cycle 2 with a deficit of -64.
Requesters 0, 2, 3 and 4 go on being admitted, its deficit rises by one
refill at a time to -50, and its head has waited 24 cycles at step 26,
well inside N(64) = 342.

Waits from any reachable state
------------------------------

``fv_qos`` follows a wait past N only when it starts at arming, two cycles
after reset. ``fv_qos_any`` lifts that limit. Its watch starts on a free
input in any cycle from cycle 4 on (reset is cycle 0), once the refill
amounts are loaded,
and ends with the grant of the watched head. The watched requester's
assumptions of the table above hold only during the watch. Before a watch
the environment is free, so a watch can start from any reachable state of
the deficits, the refill amounts, the turn and the cover flags, and several
watches can follow one another. The head must be valid from the first cycle
of the watch. The configuration and the cut credit signals are those of
``fv_qos``.

The proof runs on a copy of the package with DEFICIT_W cut from 16 to 7
bits, WEIGHT_W and QUANTUM_W from 8 to 2, AGE_W from 12 to 1 and
ROW_KEEP_LIMIT from 128 to 4 cycles, which the script makes and checks
before reading the sources. Seven bits is the smallest deficit width at
which two row charges in one cycle cannot wrap the deficit, whose floor is
then -128. The weights and quantum of the proof fit in 2 bits, and the age
counters play no part with the age cap tied to 0. At a deficit cap of 1 a
refill adds exactly 1, so the bound is stated in closed form as
N(B) = 22 + 5B, without a divider.

The bound is proved by k-induction at depth 4. The harness splits the wait
into its cycles before and after the watched head is covered and asserts
the steps of the derivation of section `Caps below the row cost`_ beside the
bound, so each step is proved as well and none is assumed. The steps are
listed below.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Step
     - Check
   * - Deficit unit
     - Every deficit is between its floor and the cap, its cover flags
       follow it, no row head is covered, and the refill amount is loaded
   * - Before cover, refill spacing
     - Cycles since the last refill plus the other weighted requesters
       that are covered is at most 4D
   * - Before cover, repayment
     - The watched deficit equals the refills of the wait minus the debt B
   * - Split
     - The wait is the sum of its cycles before and after cover, and the
       cycles before cover are at most 5 per refill plus those since the
       last refill
   * - After cover
     - Cycles after cover plus the other weighted requesters that are
       covered is at most 4D, and no more than B + 1 refills came

Together the steps give a wait of at most 5(B + 1) + 4 cycles, inside N(B).
The run is not vacuous: the fault F4 of section `Planted faults`_, which
charges grants only for rows, breaks the refill spacing at step 6 of a
BMC run from reset. ``fv_qos_any_small`` runs the same harness with the
parameter SMALL_HEADS set, so that every head carries only its direction,
its row flag and a bank among 0, 1, 4 and 5 (VBAs 0 and 1), and the pending
vectors and refresh blocks of the other VBAs are tied low. It is kept as a
faster check of the same bound, and the full heads of ``fv_qos_any`` cover
it.

Before this restatement, ``abc pdr`` was stopped undecided on the bound
alone after 1,500 s at frame 25 (8-bit deficits) and at frame 30 (small
heads), and with 6-bit deficits it found that two row charges in one cycle
wrap the deficit of the reduced package, which is why 7 bits are used. With
the bound N and no debt term, ``abc pdr`` found counterexamples in which
every watch started while the watched requester was in debt. The traces
and their corrected bounds are listed below. The refill amount A is 1 in
all of them.

.. list-table::
   :header-rows: 1
   :widths: 28 24 12 12 12 12

   * - Run
     - Weights, quantum
     - Debt B
     - Wait seen
     - N
     - N(B)
   * - ``abc pdr``, 8-bit deficits, requester 4
     - 0, 0, 2, 1, 2, quantum 2
     - 112
     - 23
     - 22
     - 582
   * - ``abc pdr``, 8-bit deficits, requester 0
     - 2, 0, 0, 2, 2, quantum not recorded
     - 15
     - Above 22
     - 22
     - 97
   * - ``abc bmc3`` depth 52, 16-bit deficits, requester 1
     - 2, 2, 2, 1, 2, quantum 2
     - 64
     - 24
     - 22
     - 342

None of the waits exceeds N(B).


Row command generator
=====================

Property
--------

Every admitted RD_row or WR_row is issued as exactly one command sequence of
the Courante-HBMC interface specification, section "Row requests", and is
retired exactly once. The harness admits one row request per VBA at a
time and keeps a reference of the row path that is independent of the
generator: for every VBA whether it holds an admitted, unfinished request,
its direction and whether its ACT A and ACT B have been granted, and for
one watched VBA (a free constant) the request's row, buffer slot, requester
and probe flag. It follows the granted column commands as one stream and
checks the following:

* ACT A is granted only for a VBA with a request whose sequence has not
  started, and ACT B only after it, both with the request's row on the
  watched VBA,
* an ACT A is never offered for a VBA that refresh blocked in the cycle
  before, and at most two sequences are activated and unfinished,
* the first column of a sequence follows both of its activates, carries
  ``o_col_first`` and goes to bank A, and column i then goes to bank A on
  even i and bank B on odd i, at column i / 2, with the direction of the
  request,
* only the last column to each bank carries auto-precharge, and the
  sequence ends after exactly 64 columns,
* on the watched VBA every column equals the beat of the request (row,
  column, slot + i in the request's block, requester, read tag kind,
  probe flag and word enables),
* a started sequence keeps its column on offer every cycle, and an offer
  stays unchanged until granted, except that ACT A may be withdrawn when
  refresh blocks its VBA or a column request to its VBA is admitted,
* ``o_row_retire_valid`` pulses once, in the cycle after the last column,
  with the request's direction,
* ``o_rd_start_valid`` is raised exactly in the cycle after the grant of ACT
  A of a client row read, when the choice can no longer be returned, with
  the read's port,
* ``o_row_pending``, ``o_vba_state``, ``o_seq_active`` and ``o_bank_need``
  match the reference.

A request that is issued twice or whose sequence is cut short fails one of
these checks, and a request that the generator drops fails the pending
check.

Each choice of the row queue must also keep the choice rules of the
Courante-HBMC interface specification, section "Row requests". The chosen
entry is valid, settled and not yet chosen, and its VBA has no column work.
No column head waits on the row path for its VBA, unless the entry holds the
aged-row token or must go before the holder by block order. A client row
read is first chosen only as its port's oldest unstarted row read while the
port can reserve return space. No other candidate ranks ahead of it in the
queue's own rank, and no row is chosen while training runs. That a held
request is eventually issued is a progress property, which
``fv_row_gen_live`` checks under a fair environment to a bounded depth.

Harness and assumptions
-----------------------

``fv_row_gen`` instantiates ``cou_row_gen`` at full size (four RD_row and
four WR_row entries, 64 columns per sequence) and connects every input
freely, with the assumptions below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Input
     - Assumption
   * - Reset
     - Asserted in the first cycle only
   * - Admission
     - Free, column requests included, which the generator must ignore. A
       row request names bank A of its VBA, its VBA holds no other
       request and its direction has a free entry, with credits returned on
       the retire pulse as the QoS arbiter counts them
   * - ACT and column grants
     - Free, only for a valid offer
   * - Timing registers, weights
     - Free every cycle
   * - Issued commands, bank open, ready vectors
     - Free every cycle
   * - Refresh block and refreshing flags
     - Free every cycle
   * - Column work, held heads, return space, promotion, ROW_AGE
     - Free every cycle
   * - Training busy
     - Free every cycle. While it is set no row may be chosen, which the
       harness checks beside the choice rules
   * - Watched VBA
     - Free constant

The induction needs invariants that tie the reference to the generator's
state, and the harness asserts them beside the property: the valid entries
per VBA and per direction equal the reference counts, the age order and the
rank of settled entries are strict, each entry has the direction (and on
the watched VBA the payload) of its VBA's request in the reference, the
chosen entries are exactly those in the two sequence slots, the slots hold
their entries' fields, the reference's activates match the slots, an entry
counts as started exactly when its ACT A has been granted, at most one
waiting entry holds the token and none does from the cycle after training
starts, and the ACT and column offers are those of the slots. The
invariants and the choice rules are the only checks that name internal
signals of the generator.

``fv_row_gen_small`` runs the same harness on a copy of the package with
ROW_BEATS set to 8, which the script makes before reading the sources and
checks. It serves the planted faults, whose traces must end within a BMC
run.

``fv_row_gen_live`` checks progress with the environment made fair: every
offer is granted in the cycle it is made, the late phase reports only a
granted command, banks are closed and ready for ACT, and refresh stays away.
Only row requests are admitted, no VBA has column work or a held column
head, every port can reserve return space and none promotes, training is
off, and the timing registers, weights and ROW_AGE are constant, with
ROW_AGE at most 3. The run is reduced as listed below, through harness
parameters and a copy of the package that the script makes and checks.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Size
     - Full
     - Progress run
   * - Row entries per direction (ROW_ENTRIES)
     - 4
     - 2
   * - Columns per sequence (ROW_BEATS)
     - 64
     - 4
   * - Weight width (WEIGHT_W)
     - 8
     - 2
   * - VBAs that receive requests
     - 8
     - 3
   * - Requesters, largest weight
     - 5, 255
     - 2, 2
   * - tRRDS, tCCDS, tRCDRD, tRCDWR, tR2RS, tW2WS
     - Free
     - At most 2 tCK

The bound is stated in closed form from two steps, which the harness checks
with counters of their own. While any request is held, some sequence
finishes within G = 31 cycles of the last one. While the watched VBA holds
a request, at most K = 7 sequences of other VBAs finish before its own. The
wait of the watched VBA is then at most (K + 1)(G + 1) - 1 = 255 cycles,
and a last check ties the wait counter to the two step counters. The
structural invariants of the induction (section above) are assumptions of
the progress run. ``fv_row_gen_live_inv`` proves them by k-induction at
depth 2 for the same reduced build with the environment free, so they hold
in the fair environment as well. The payload checks are left out of the
progress run, because progress does not read the payload.

Three VBAs are needed for the choice order to matter. With two, the other
VBA never has a candidate while its own sequence runs, because the harness
admits its next request only when the running one finishes, and the next
choice is made before that. The watched VBA is then chosen next
whatever its weight and age, so a fault in the choice order cannot show.


Result
------

``fv_row_gen`` is proved by k-induction at depth 2 (``smtbmc bitwuzla``) for
every reachable state at full size, and ``fv_row_gen_small`` likewise at 8
columns (section `Results`_). The invariants are written through a macro,
so that the progress run can take them as assumptions, and a failing
invariant is therefore reported without its source line. Timing values,
weights, ROW_AGE, column work, held heads, return space, promotion, grants,
refresh flags and bank state are free every cycle, so the result holds for
any timing writes and any arbiter that keeps the grant rule. The choice
rules were not shown to fail on a broken choice, because no planted fault
removes one of them. Before the invariants were written, ``abc pdr`` was
stopped undecided after 24 minutes at full size and after 13 minutes at 8
columns. With the invariants, the induction step of ``smtbmc yices`` at
depth 3 had not finished after 15 minutes on the 8-column build, which is
why the scripts use bitwuzla. The faults F10, F11 and F13 of section
`Planted faults`_ show that the checks fail on a broken generator and that
whole sequences are reached on the 8-column build. F11 is caught by an
invariant rather than by the choice rules. No cover run shows a whole
64-column sequence at full size.

``fv_row_gen_live`` is a bounded result. It holds to a BMC depth of 48
cycles from reset (``abc bmc3``). A violation of the gap step needs a
request held for 33 cycles without a finish, so it can show from step 34,
and the depth follows that step past its bound for waits that start in the
first 14 cycles. A violation of the other step needs eight sequences of
other VBAs to finish during one wait, at least 32 cycles of columns, so the
depth reaches it only for a wait that starts in the first cycles and sees
those sequences nearly back to back. Planted fault F19 (no aged-row token)
breaks that step at step 46, close to the depth. The composite bound of 255
cycles is not reached by any trace of that depth, and it holds only as far
as the two steps and the tie check do. The run does not cover a wait that
starts later in a trace, refresh, banks left open, grants held back by the
command arbiter, column work, promotion, ports without return space,
training, more than three VBAs or two requesters, or the full entry and
column counts.

No unbounded form was decided. With ``abc pdr`` every form tried was
stopped undecided after 2 to 20 minutes, with the engine adding frames one
clause at a time, which is how it pushes a counter rather than finding an
invariant: the single wait counter at 8 columns and full entries (bound
511), the same at 4 columns and two entries per direction (bound 255), the
two-step form at that size, then with two VBAs, two requesters and weights
up to 2, the gap step alone, and the two-step
form with the structural invariants assumed. A k-induction of the steps
would need further invariants that bound the generator's wait registers
and rank the candidates of the choice, and these were not written. A BMC
deep enough to reach the composite bound did not finish either: at two
VBAs ``abc bmc3`` reached depth 100 of 300 in 12.5 minutes on the loaded
machine and was stopped, and at three VBAs depth 49 of 64 took 3.5
minutes, with the last frames taking about a minute each.


Read data order
===============

Property
--------

Every R beat of ``cou_axi_port`` belongs to the oldest outstanding burst of
its ID, and a burst whose first beat has been sent holds the R channel until
RLAST. Each burst sends ARLEN + 1 beats with RLAST on the last only, and a
beat held for RREADY keeps its payload. The harness splits each accepted
burst into pieces by the AXI4 address rules and numbers the pieces of each
pseudo-channel in AR order, and a granted queue head must be the block of the
next piece. A grant must also find no older burst of its ID with a piece
still to grant on either pseudo-channel, so reads of one ID are admitted in
AR order across both pseudo-channels. The back end returns the grant count as data, so each beat must
carry the data of its own piece, with SLVERR where the back end flagged an
error. A refused burst returns zero data with SLVERR. In a liveness mode
every burst is to end within K = 18 cycles of its AR handshake, the sum of
3 cycles from AR to the queue head, 3 for three more pieces, 3 in the back
end, 6 from the return buffer to R and 3 for earlier beats.

Harness and assumptions
-----------------------

``fv_axi_rd_order`` instantiates ``cou_axi_port`` with the assumptions
below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Input
     - Assumption
   * - Reset
     - Asserted in the first cycle only
   * - AR
     - IDs 0 and 1, ARLEN 0 or 1, INCR, any size and address, held while
       waiting, at most two bursts outstanding
   * - AW and W
     - Idle
   * - Partition and mode
     - Free constants
   * - R ready
     - Free, high in the liveness mode
   * - Queue grants
     - Only for a valid head, at most four reads held per pseudo-channel,
       every head at once in the liveness mode
   * - Return-buffer writes
     - For any held read, in any order, from the cycle after its grant, with
       a free error flag, within three cycles in the liveness mode

Only the low eight data bits are driven and checked, so the unused
return-buffer bits are removed (Yosys ``opt_mem``).


Result
------

The property holds to a BMC depth of 14 cycles. The liveness bound K = 18
needs a depth of 20 and is not reached at that depth. In earlier runs, not
repeated for this release, a cover run reached a refused burst at cycle 7
and a two-piece burst and a burst behind another of its ID at cycle 12, and
bursts of four beats with WRAP and FIXED reached depth 10 in about three
minutes, each frame taking about four times the one before. The proof is
therefore kept to two-beat INCR bursts.


Refresh postponement
====================

Property
--------

Refresh is never postponed past the cap of the Courante-HBMC interface
specification, section "Refresh". A reference schedule in the harness ticks
every T_REFIPB cycles while refresh runs (after the sweep, with refresh
enabled), the first tick T_REFIPB - 1 cycles after it starts, and counts the
batches owed. It takes the enable of the previous cycle, as the engine
registers it. A batch leaves the count when its first REFPB is granted. The
harness checks the following:

* the owed count never exceeds cap + 1, where the cap is the programmed value
  clamped to 7 as ``cou_refresh`` clamps it,
* while more than cap batches are owed, the next VBA in round-robin order is
  blocked and any refresh offer is forced,
* every granted REFPB goes to the next bank of the round-robin order, bank A
  and then bank B of each VBA, VBA after VBA,
* nothing is offered before recovery, and the sweep ends after 16 REFPB,
* a postponement is counted only in the cycle after a tick, since the
  engine registers its counter events,
* an offer waits until phase 1 of its cycle is tRREFD after the last REFPB,
  and the second REFPB of a batch is offered from that cycle on,
* a VBA is flagged refreshing from its second REFPB to the end of its tRFCpb,
  counted in tCK with the phase of each grant, and the refresh shadow is the
  OR of those flags.

The last two properties check that the spacing and tRFCpb counters, which are
loaded in the cycle after the grant, keep the same intervals in tCK as a load
in the grant cycle.

Harness and assumptions
-----------------------

``fv_refresh`` instantiates ``cou_refresh`` with short intervals and turns
each grant into an issued REFPB to the offered bank. The assumptions are
listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Input
     - Assumption
   * - Reset
     - Asserted in the first cycle only
   * - Timing
     - Reset values, except T_REFIPB 16 cycles, tRREFD any value from 1 to 3
       tCK and tRFCpb any value from 1 to 7 tCK, each constant
   * - Postponement cap
     - Any value from 0 to 15, constant
   * - Refresh enable
     - Free every cycle
   * - Recovery
     - Free, stays asserted once asserted
   * - Row pending, column pending, bank open
     - Free every cycle
   * - Grant
     - Only for a valid offer, in either phase. A forced offer is granted
       within 3 cycles

The grant within 3 cycles stands for the refresh-at-cap bound of the
Courante-HBMC microarchitecture, section "Bounds", which is 179 cycles
against a T_REFIPB of 4157 cycles at the reset timings.

Result
------

The properties are proved by ``abc pdr`` for every reachable state, with
the counters loaded a cycle after the grant (section `Results`_). A
copy of the harness with T_REFIPB cut to 6 cycles failed in an earlier
release, which shows that the proof depends on the interval and is not met
trivially. That copy was not run again for this release.


Drift commits
=============

Property
--------

The drift tracker writes moved main taps to the PHY's shadow registers and
takes them into the main taps with a COMMIT in a data cycle that it keeps
free of bursts by holding column commands in the command arbiter. The
harness keeps the stored taps, the PHY's shadows and main taps, and the data
bus of each pseudo-channel in tCK, and checks the following:

* a COMMIT at the PHY port finds no burst's data in its data cycle on its
  pseudo-channel,
* every shadow write lies within one tap of the main tap it will replace, so
  no main tap moves by more than one tap at a commit,
* every store write keeps the main tap or moves it by one step, up or down,
  without wrapping, and a moved tap goes to its shadow in the same cycle
  with the same pseudo-channel and value, and every shadow write moves a
  stored tap,
* once the tracker is idle, the PHY's main taps equal the stored taps.

Harness and assumptions
-----------------------

``fv_drift`` instantiates ``cou_drift`` with one bit per pseudo-channel and a
commit lead of 8 cycles instead of 64. The PHY control output is registered
in the harness, as ``cou_maint`` registers it at the port. A column command
granted in a cycle is placed on the data bus a cycle later, with free phase,
direction and pseudo-channel, at the programmed read or write latency. The
tracker looks a bit up in one cycle and steps and writes it in the next, so
the harness answers each lookup from its own copy of the stored taps. The
assumptions are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Input
     - Assumption
   * - Reset
     - Asserted in the first cycle only
   * - Drift period
     - 1 to 8, constant
   * - Budget
     - 0 to 64, constant
   * - RL, WL, tRTW, tWTR
     - Constant, RL and WL at most 12 and WL at least 2, so that twice the
       commit lead less two exceeds every latency, as RD_LAT makes it at the
       top level
   * - Column commands
     - Free every cycle, except that none is granted in a phase and
       direction that the tracker holds (the command arbiter masks its
       interval checks with the holds, and a_col_not_held checks it in every
       top-level test)
   * - Enable, shadow, bus direction, operation ready, port quiet, results
     - Free every cycle
   * - Looked-up edge distances
     - Free every cycle, with both window edges inside the tap range

``fv_drift_cover`` runs the same harness in cover mode with two cover
points: a commit on pseudo-channel 0 and a commit on pseudo-channel 1.

Result
------

``fv_drift`` is proved by ``abc pdr`` for every reachable state in 417 s
(412 s process time), run alone. A first run, at a commit lead of 8 and
latencies up to 12, found a counterexample: a write granted in the cycle in
which the commit was chosen reached the commit's data cycle, because the
holds were registered only from the cycle after the choice. The holds are
now computed in the cycle of the choice as well. The rerun at that size was
stopped undecided at its 720 s limit, and the size was reduced to the one
listed. A copy of the RTL without the read hold of the commit cycle fails at
step 36 (fault F9, section `Planted faults`_). ``fv_drift_cover`` reaches a
commit on pseudo-channel 0 at step 36 and on pseudo-channel 1 at step 39
(``smtbmc yices``, depth 50, 23 s), so commits do happen under these
assumptions.

Concurrent assertions
=====================

Each property is also written as concurrent SVA, at the end of the module
it belongs to or in an assertion module bound to it from ``dv/sva``, and
runs in every Verilator simulation. The bound modules are part of the
top-level build (``dv/tb/tb.f``) but not of the unit testbenches. The
assertions are listed below.

.. list-table::
   :header-rows: 1
   :widths: 22 34 44

   * - Property
     - Location
     - Assertions
   * - Command timing
     - ``cou_timing_ref``, instantiated in ``cou_timing``
     - ``a_ref_state``, ``a_ref_rcd``, ``a_ref_pre``, ``a_ref_act``,
       ``a_ref_rfc``, ``a_ref_rrd``, ``a_ref_faw``, ``a_ref_ccd``,
       ``a_ref_rtw``, ``a_ref_wtr``, ``a_ref_rrefd``, ``a_ref_bus``,
       ``a_ref_open``, from an interval reference in absolute tCK
   * - Command timing
     - ``cou_cmd_arb``, assertions block
     - ``a_row_checked``, ``a_col_checked``: a command goes out only in a
       phase whose exact check it passed
   * - Firewall
     - ``cou_axi_port``, assertions block
     - ``a_fw_pc``, ``a_fw_bank``, ``a_fw_maint`` on every request placed in
       a queue, and ``a_fw_head_pc``, ``a_fw_head_bank``,
       ``a_fw_head_maint`` on the queue heads
   * - Read order
     - ``cou_axi_port_rd``, assertions block
     - ``a_rd_room``, ``a_rd_owed``, ``a_rd_order``, ``a_rd_last``,
       ``a_rd_refused``, from a table of accepted bursts numbered per ID in
       AR order
   * - Service bound
     - ``cou_qos``, assertions block
     - ``a_served_in_bound``, per pseudo-channel and requester
   * - Issue once
     - ``cou_col_sched``, assertions block
     - ``a_rd_alloc_one``, ``a_rd_alloc_none``, ``a_wr_alloc_one``,
       ``a_wr_alloc_none``, ``a_rd_issue_valid``, ``a_wr_issue_valid``,
       ``a_rd_kept``, ``a_rd_freed``, ``a_wr_kept``, ``a_wr_freed``
   * - Row issue once
     - ``cou_row_gen`` and ``cou_row_gen_queue``, assertions blocks
     - ``a_shape_first``, ``a_shape_not_first``, ``a_shape_bank``,
       ``a_shape_column``, ``a_shape_auto_pre``, ``a_shape_end``,
       ``a_not_interrupted``, ``a_retire``, ``a_slots_apart``,
       ``a_adm_space``, ``a_pick_onehot``, ``a_retire_chosen``,
       ``a_drop_chosen``, ``a_one_chosen_per_vba``
   * - Row issue once
     - ``cou_sva_row_gen``, bound to ``cou_row_gen``
     - ``a_once_room``, ``a_once_act``, ``a_once_start``, ``a_once_flag``,
       ``a_once_vba``, ``a_once_dir``, ``a_once_retire``,
       ``a_once_retire_dir``, ``a_once_pending``, from a reference of
       admitted and unfinished row reads and row writes per VBA kept at the
       unit's ports
   * - Row choice rules
     - ``cou_row_gen`` and ``cou_row_gen_queue``, assertions blocks
     - ``a_pick_cand``, ``a_pick_live``, ``a_pick_reserve``,
       ``a_block_order``, ``a_token_first``, ``a_token_onehot``,
       ``a_token_holder``, ``a_token_train``, ``a_rank_total``,
       ``a_age_strict``, ``a_credit_limit``, ``a_no_choice_in_training``
   * - Refresh cap
     - ``cou_refresh``, assertions block
     - ``a_grant_offer``, ``a_offer_held``, ``a_grant_issued``,
       ``a_ref_cap``, ``a_forced_blocks``, ``a_round_robin``,
       ``a_spacing``, ``a_quiet_before_recovery``, ``a_swept_after_sweep``,
       ``a_state_legal``
   * - Drift updates
     - ``cou_drift`` and ``cou_drift_round``, assertions blocks
     - ``a_update_between_bursts``, ``a_one_tap``, ``a_moved_tap_to_phy``,
       ``a_one_look``, ``a_one_step``, ``a_no_stale_look``,
       ``a_step_after_look``, ``a_op_needs_credit``, ``a_window_around_tap``,
       ``a_window_in_range``, ``a_one_access``, ``a_probe_set_free``,
       ``a_op_after_set``

Every property of the table runs in Verilator, which builds every unit and
top-level test with ``--assert``, and none of the files is read with
SYNTHESIS defined there. ``cou_sva_row_gen`` checks at the ports of
``cou_row_gen`` what ``fv_row_gen`` proves: an ACT and a sequence start only
for a VBA with an admitted, unfinished request of the sequence's direction,
a sequence keeps its VBA and direction, each sequence retires once in the
cycle after its last column with its direction, and ``o_row_pending``
follows the reference, so a request that is dropped or issued twice fails.
Rows of one VBA need not run in admission order, so the reference keeps
counts only.
An earlier form of the module, which kept each VBA's requests in admission
order, fired (``a_once_retire_dir``) on a deliberately broken copy whose
retire pulse carries the wrong direction (``row_gen`` testbench with the
bind added, ``rand_rows``, seed 3). That check was not repeated on the
current form.

Two proved properties have no concurrent assertion of their own. The row
progress bound of ``fv_row_gen_live`` holds only in the fair environment of
that run. Outside it, a client row read is a candidate only while its port
can reserve return space, which frees as the client takes its R data, and
its wait for the aged-row token counts only then. Training holds every
choice. The unit therefore gives no bound in cycles alone, and
``a_pick_live`` checks only that a candidate is chosen whenever the
generator asks for one. The row start bound S of the Courante-HBMC
interface specification, section "Latency bounds", is checked instead in
every top-level test by the testbench's bound monitor ``cou_bound_mon``, at
the AXI ports and the PHY command stream. It leaves out rows during
recovery, training and with registers off their reset values, and such a
row that waits without end is caught only by the test's own time limit.
The service bound from any reachable state of
``fv_qos_any`` is the same bound as ``a_served_in_bound``, which counts
waits only while the age cap is 0, so the top-level tests, which keep the
age cap at 1024, never reach it (see below).

The interval reference stores deadlines when each command is issued,
because a new timing value applies only to intervals that start after the
write. In the cycle a timing register changes it takes the smaller of the
old and new value. The firewall assertions judge a request against the
partition in force, and after a partition write they wait until every burst
accepted before the write has completed, because a burst is judged at its
handshake. The read-order table holds 36 bursts, because a burst leaves the
port's own table when its last beat enters the R output queue, so up to 36
reads can be outstanding at the AXI port. The service-bound assertion counts
a requester's wait only while its column head is eligible and not granted,
it has no head on the other pseudo-channel, the configuration is unchanged,
the age cap is 0, every valid head has queue space and every weighted
deficit is at most the deficit cap. It restarts the count when any of these
lapses, so it does not count in tests that run with the age cap on. It
checks N(B) of section `Weighted service bound`_ in both forms. B is read
from the deficit in the first cycle of the wait, and A, D and W from the
configuration. The debt term is added one refill period per cycle from the
start of the wait, which avoids a divider. The allowance stays ahead of the
wait while it grows, so the check is exact. From a cap of 64 the allowance
also grows by one in every cycle in which the turn holder of either arbiter
is a row head that waits for its VBA.

The top-level share and latency tests (``shares_8422``, ``weight_rewrite``,
``full_queues`` and their row forms, ``row_read_latency``) leave
QOS_AGE_CAP at its reset value of 1024, as their sources show, so the
service-bound assertion counts no wait in them.
In the unit tests it counts waits in ``service_debt`` and in the segments of
``random`` that draw an age cap of 0. ``service_debt`` drives ports 1 and 3
with one row in four, so they go into debt, with the age cap off, for 40,000
cycles at a cap of 48 and a quantum of 4 and then for 40,000 cycles at a cap
of 1024 and a quantum of 64. It fails unless at least 100 waits that start
in debt reach the assertion at each cap. The results of seed 17 are listed
below (``make test-unit UNITS=qos_arb``).

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Figure
     - Cap 48
     - Cap 1024
     - Both
   * - Waits that start in debt
     - 402
     - 136
     -
   * - Longest such wait once the debt term is complete (cycles)
     - 3,656
     - 7,071
     -
   * - Bound N(B) of that wait (cycles)
     - 32,103
     - 90,198
     -
   * - Cycles with a turn holder that waits for its VBA
     -
     -
     - 6

At a cap of 48, N alone is 258 cycles, so the earlier form of the assertion
without the debt term would have fired on legal waits of this test.

In the previous release each timing, firewall, read-order, service-bound
and issue-once assertion was shown to fire on a deliberately broken copy of
its unit, run with the unit test that reaches the broken logic, and ran
without firing in the unit tests of ``axi_port``, ``qos_arb``, ``col_sched``
and ``timing`` and in the top-level suite (``make test``). That check was not
repeated for this release except for the service-bound assertion, and the
refresh and drift assertions have no such check on record.

The service-bound assertion was shown to fire in this release on two
deliberately broken copies of the QoS sources, run outside ``make`` with the
``qos_arb`` testbench and ``+verilator+error+limit`` raised so that the run
goes on past the testbench's own grant check. These are deliberate test
bugs, applied to copies only. The results are listed below.

.. list-table::
   :header-rows: 1
   :widths: 34 22 44

   * - Broken copy
     - Test, seed
     - Result
   * - ``cou_qos_arb``: requester 4 is never ready or owing
     - ``service_debt``, 17
     - Fires for requester 4 on pseudo-channel 0 in testbench cycle 260 (the
       testbench's grant check fails from cycle 5)
   * - As above
     - ``random``, 10 and 11
     - Does not fire. The count restarts at each configuration change,
       every 1,500 cycles, and runs only in segments that draw an age cap of
       0 (grant check fails)
   * - ``cou_qos_deficit``: a grant is charged only for a row (fault F4)
     - ``service_debt``, 17
     - Fires for requester 1 on pseudo-channel 0 in testbench cycle 4,694
       (the testbench's grant check fails from cycle 19)
   * - As above
     - ``random``, 10 and 11
     - Does not fire (grant check fails)

The unbroken sources pass all 17 ``qos_arb`` tests without a firing.


Ordering models
===============

Admission, the row choice and the column scheduler pipeline are also
checked with the Murphi models of ``dv/murphi``, which ``make model`` runs.
Their rules, planted variants and results are given in the Courante-HBMC
ordering models.

Planted faults
==============

The faults below are deliberate test bugs. ``dv/formal/faults.sh BUILD
[ID ...]`` applies each one to a copy of the RTL and the proof scripts in
``BUILD``, never to the product, and runs the named proof on the copy. A
bounded proof's copy runs with its own engine and depth, and an unbounded
proof that uses k-induction runs as a BMC from reset at the depth given,
because a failed induction step is no counterexample. The PDR proofs keep
their own engine. A fault counts as caught only when the engine returns a
counterexample. A run stopped by the time limit (FAULT_TIMEOUT, 900 s by
default) or a build error is reported as missed. The faults run FORMAL_JOBS
at a time, and the script exits with a nonzero status when any is missed.
``faults.sh`` is not part of ``make formal`` or CI. The faults were run for
this release with ``make formal-faults``, three at a time on a loaded
machine, with the results listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 18 30 20 26

   * - ID
     - File
     - Fault
     - Proof, engine and depth
     - Result
   * - F1
     - cou_timing_pkg.sv
     - ``phase_load`` subtracts one tCK more, so every interval is one tCK
       short
     - fv_timing_rtp, bmc3, 40
     - Caught at step 12 (interval check of phase 0)
   * - F2
     - cou_addr_map.sv
     - ``a_in_range`` loses its upper bound
     - fv_addr_map, smtbmc yices, 3
     - Caught at step 1 (bank range check)
   * - F3
     - cou_addr_map.sv
     - As F2
     - fv_firewall, bmc3, 8
     - Caught at step 7 (engine verdict, check not named)
   * - F4
     - cou_qos_deficit.sv
     - A grant is charged only for row requests
     - fv_qos_any, bmc3, 20
     - Caught at step 6 (refill spacing step)
   * - F5
     - cou_col_sched.sv
     - A granted column offer is not cleared
     - fv_col_sched, bmc3, 8, at 8 read and 4 write entries
     - Caught at step 7 (offered read is a pending read)
   * - F9
     - cou_drift.sv
     - The read hold of the commit cycle is removed
     - fv_drift, bmc3, 48
     - Caught at step 36 (a commit finds no burst in its data cycle)
   * - F10
     - cou_row_gen.sv
     - Auto-precharge only on the last column of bank B
     - fv_row_gen_small, bmc3, 24
     - Caught at step 13 (column kind check)
   * - F11
     - cou_row_gen_queue.sv
     - Candidates of equal key are not ordered by age, so the choice order
       is no longer total
     - fv_row_gen, bmc3, 8
     - Caught at step 4 (an invariant, not named). No row is chosen in
       the trace
   * - F13
     - cou_row_gen_queue.sv
     - A retired entry stays valid
     - fv_row_gen_small, bmc3, 24
     - Caught at step 15 (pending check)
   * - F14
     - cou_refresh.sv
     - A batch is forced only once two more than the cap are owed
     - fv_refresh, pdr
     - Caught at step 41 (forced block at the cap)
   * - F15
     - cou_qos_arb.sv
     - Client heads are stopped as in training at all times
     - fv_qos, bmc3, 30, at 7-bit deficits
     - Missed in the latest run, on this RTL and on the RTL before the
       registered grant (a known issue). Caught at step 26 (service bound)
       in an earlier run
   * - F16
     - cou_axi_port_rout.sv
     - The back end's error flag of a slot is dropped from RRESP
     - fv_axi_rd_order, bmc3, 14
     - Caught at step 12 (engine verdict, check not named)
   * - F17
     - cou_qos_deficit.sv
     - As F4
     - fv_qos_any_small, bmc3, 20
     - Caught at step 6 (refill spacing step)
   * - F18
     - cou_timing_load.sv
     - ACT to ACT in one bank group is spaced by tRRDS alone, not the
       larger of tRRDS and tRRDL
     - fv_timing, bmc3, 40
     - Caught at step 12 (interval check of phase 0)
   * - F19
     - cou_row_gen_queue.sv
     - The aged-row token is never taken
     - fv_row_gen_live, bmc3, 48
     - Caught at step 46 (at most K sequences of other VBAs ahead)
   * - F20
     - cou_row_gen_queue.sv
     - As F13, on the build of the progress run
     - fv_row_gen_live_inv, bmc3, 16
     - Caught at step 11 (pending check)

F16 was first run in an earlier release at a depth of 12, below the proof's
own depth of 14, and passed, so its row was set to 14. F11 fails an
invariant that is written through a macro, so its check is not named. Its
trace holds two settled entries and no choice, which is where the strict
choice order of settled entries breaks. The runs of F3 and F16 name no
check, because SymbiYosys had not written the trace when the run ended (F3
was still writing it at the 900 s limit), and the engine's verdict counts.
F9 removes the read hold of the drift commit
and runs as a BMC of depth 48, which found a trace at step 36 in 12 s, run
alone with ``faults.sh`` and the ID. F11 breaks the order rule of the row
queue and F19 the aged-row token. Without the token, a row of a requester
with weight 0 or without credit can be passed by rows of other VBAs without
limit, so F19 fails the step that bounds the sequences of other VBAs ahead.
Both were run with ``faults.sh`` and their IDs. The block order is not the
target of F11, because the harness admits one row per VBA at a time and so
never holds two rows of one block. F6 to F8 of the previous release were
applied by hand to a wrapper of the port and are replaced by F16, which
``faults.sh`` applies to the RTL. The drift cover run ``fv_drift_cover`` has
no planted fault, because it checks that commits are reachable rather than a
property.


Harness connections
===================

Every harness connects its unit by port name, so a port that is renamed
stops the proof at elaboration rather than being connected silently to the
wrong signal. A port that is added stays unconnected until the harness is
updated. ``fv_row_gen`` leaves ``o_row_work`` of ``cou_row_gen`` open,
``fv_col_sched`` leaves ``o_work`` of ``cou_col_sched`` open, and
``fv_timing`` leaves ``o_bank_row_path`` of ``cou_timing`` and the column
holds ``i_hold_rd`` and ``i_hold_wr`` of ``cou_cmd_arb`` open. Some
harnesses also read or cut internal signals of the unit, for assumptions
and for the invariants of an induction. These follow the RTL and must be
updated with it. The dependencies are listed below.

.. list-table::
   :header-rows: 1
   :widths: 22 26 52

   * - Harness
     - Unit ports
     - Internal signals
   * - fv_timing
     - cou_timing, cou_cmd_arb
     - ``u_timing.owner_row_r``, and RECOVERY_CYCLES of the package
   * - fv_addr_map
     - cou_addr_map
     - None
   * - fv_firewall, fv_axi_rd_order
     - cou_axi_port
     - None
   * - fv_qos
     - cou_qos
     - Of each ``u_qos.g_arb[pc].u_arb``: ``space_ok``, ``in_use``,
       ``resv_ok`` (cut by the script), ``head_class``,
       ``row_rd_in_use_r``, ``row_wr_in_use_r``. Of ``u_qos.u_deficit``:
       ``deficit_now``
   * - fv_qos_any
     - cou_qos
     - As fv_qos, and ``aged_r`` of each arbiter and ``cover_col``,
       ``cover_row``, ``refill``, ``refill_amount_r`` of
       ``u_qos.u_deficit``
   * - fv_col_sched
     - cou_col_sched
     - ``u_sched``: ``adm_valid_r``, ``adm_r``, ``rd_valid``, ``rd_src``,
       ``rd_slot``, ``wr_valid``, ``wr_src``, ``wr_slot``, ``rd_retire_r``,
       ``wr_retire_r``, ``off_rd_oh_r``, ``off_wr_oh_r``, ``off_write_r``,
       ``off_rmw_r``, ``u_rmw.state_r``
   * - fv_row_gen
     - cou_row_gen
     - ``u_row_gen``: ``next_valid_r``, ``next_entry_r``, ``next_seq_r``,
       ``next_first_r``, ``next_act_a_r``, ``next_act_b_r``,
       ``run_valid_r``, ``run_entry_r``, ``run_seq_r``, ``run_idx_r``,
       ``run_started_r``, ``act_offer_b_r``, ``col_adm_r``.
       ``u_row_gen.u_queue``: ``valid_r``, ``fresh_r``, ``chosen_r``,
       ``started_r``, ``client_rd``, ``port_first``, ``first_cand``,
       ``o_pick``, ``older_r``, ``rank_r``, ``token_r``, ``token_path``,
       ``vba_r``, ``row_r``, ``base_r``, ``src_r``, ``probe_r``
   * - fv_refresh
     - cou_refresh
     - None
   * - fv_drift
     - cou_drift
     - None


Not proved
==========

The following are not proved, or are proved with limits.

* The training engine has no proof of its own. The rank of the row choice
  (promotion, round credit, weight and age) and the generator's timing of
  the first column are not checked by ``fv_row_gen``, which takes the
  queue's own rank and any timing the generator makes. They rest on
  simulation and, for the intervals, on the timing proofs. The harness
  admits one row per VBA at a time, so the order of rows within a VBA,
  block order included, is not covered by the proof. That every held row
  request is finished within a bound is checked only by
  ``fv_row_gen_live``, at a reduced size, with a fair environment and a BMC
  depth of 48 cycles, which does not reach the composite bound of 255
  cycles. No unbounded form is decided (known issue). The top-level tests
  check the row start bound S in the testbench's bound monitor, not with a
  concurrent assertion (section `Concurrent assertions`_).
* ``fv_row_gen`` checks the beat payload (row, slot, requester, probe flag)
  on one watched VBA, a free constant, and the sequence shape on every VBA.
  Its invariants and choice rules name internal signals of ``cou_row_gen``
  and ``cou_row_gen_queue`` and must follow changes to them.
* Read data order at ``cou_axi_port`` is proved to a BMC depth of 14 with
  two IDs, two outstanding INCR bursts of at most two beats and the low eight
  data bits. Longer bursts, WRAP and FIXED are not covered by the proof, and
  the bound K = 18 on the time to RLAST is not reached at that depth.
* The timing proofs use intervals of at most 4 tCK, tRFCpb of at most 8, WL
  of at most 8, RL of at most 10 and a reset recovery of 8 cycles, and timing
  registers that stay constant. The write data-bus map of ``cou_timing``
  covers RL - WL up to 128 tCK and falls back to waiting for the end of a
  read burst beyond that, and the fallback is reached by no proof or test.
  Timing writes under traffic are covered only by the concurrent reference
  in ``cou_timing_ref``.
* The firewall proof of the whole port is bounded at 10 cycles, which covers
  the first pieces of a burst. The per-beat decision is proved for every
  burst by ``fv_addr_map``, and the splitter draws every piece from the
  accepted address, but later pieces of long bursts are not reached.
* The service bound is proved with the age cap off, a deficit cap of 1,
  weights of at most 2, a quantum of at most 2, space
  for every head and no head of the watched requester on the other
  pseudo-channel. ``fv_qos`` is bounded at 30 cycles, runs at 7-bit deficits and
  checks the bound only for waits that start with a debt of 0 or 1. ``fv_qos_any`` proves it
  for every wait at 7-bit deficits. For a deficit cap of 64 or more,
  including the reset cap of 1024, the bound carries the row-hold term S,
  which no proof covers.
* The planted fault F4 (columns not charged) starves only a requester that
  is in debt from a row admission, because the others then stay covered and
  no refill comes. A row leaves a debt of at least 63, so the wait that
  breaks N(B) is longer than 300 cycles and ``fv_qos`` at depth 30 cannot
  reach it. F4 is caught by ``fv_qos_any`` instead, and F15 is the fault of
  ``fv_qos``.
* The formula for larger caps and weights rests on the derivation and on
  the concurrent checker, not on a proof. The concurrent checker counts no
  wait in the top-level share and latency tests, which run with the age cap
  on. Aged
  admissions, queue-full turns and a watched requester with heads on both
  pseudo-channels are not covered.
* The column scheduler proof is bounded at 10 cycles, on a copy of the
  package with 8 read and 4 write entries (RD_ENTRIES, WR_ENTRIES and their
  index widths) instead of 64 and 32, so entry indices above those and a
  queue of more than 8 reads are not covered. At full size it passed in
  365 s of wall-clock time and 208 s of process time, run three at a time
  on a loaded machine, and in 187 s and 89 s at the reduced size. It has no
  progress part. A fair arbiter and a ready tracker are not modelled, so no bound on
  the time to issue is proved, only that a request is never issued twice and
  never lost within the depth.
* The refresh proof uses T_REFIPB of 16 cycles, tRREFD of 3 and tRFCpb of 5,
  and assumes a forced offer is granted within 3 cycles. That the command
  path grants a forced REFPB within the refresh-at-cap bound at the reset
  timings rests on the sum in the Courante-HBMC microarchitecture, section
  "Bounds", not on a proof.
* The drift proof uses two bits per pseudo-channel, a drift period of at
  most 8 and a budget of at most 4. It takes ``i_inflight`` from the harness,
  so that the back end reports every burst in flight to the tracker is not
  proved.
