.. ============================================================================
.. ordering_model.rst : Murphi models of admission and column scheduling
.. ============================================================================

###############
Ordering models
###############

.. sectnum::


The admission exclusion, the claims and the column scheduler pipeline are
checked with two Murphi models before their RTL is written. The models are
run with Rumur. ``admission.m`` works at message level and covers admission,
exclusion, claims, training and the response order of the AXI ports.
``col_sched.m`` works cycle by cycle and covers the column scheduler of one
pseudo-channel with its two selection stages, the command arbiter re-check
and the bank-state tracker. Both sit in ``dv/murphi`` and are run by
``dv/murphi/run.sh``, which ``make model`` calls. They are not part of CI.


Admission model
===============

Contents
--------

Every address in the model lies in bank 11 (bank A of VBA 7) of pseudo-channel
0, so the row path of the VBA and the column path of the bank exclude each
other at admission. The model contains the elements listed below.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Element
     - Modeled as
   * - Client port 0
     - Up to two requests, IDs 0 and 1, each one of RD, WR (64 bytes, on X0
       or X1), RD_row or WR_row (the 4 KB block that holds X0 and X1)
   * - Client port 1
     - One request of the same kinds, ID 0
   * - Maintenance port
     - At most one drift probe (RD or WR of the maintenance address M)
       outside training, then the write-deskew pair (WR M, RD M)
   * - Port request queue
     - One per requester for pseudo-channel 0, admitted in order from its
       head
   * - QoS admission
     - Any admissible head may be admitted in any step. A head is admissible
       when client admission is not stopped, it is not held by exclusion or
       by a claim, and its queue has space.
   * - Exclusion and claims
     - As in Courante-HBMC Architecture, section 6, including the
       maintenance port
   * - Column path
     - Two client read entries, one client write entry, one reserved read and
       one reserved write entry for the maintenance port. Any pending entry
       issues once no older pending entry to its address conflicts (RAW, WAR,
       WAW in admission order).
   * - Row path
     - At most two pending row requests on the VBA, executed in admission
       order, each sequence as one step
   * - Responses
     - B at admission. R in ID order, with requests of one ID in request
       order, as soon as the read data is in the return buffer.
   * - Training
     - At most one train_start, at any time. It stops client admission,
       waits until no request is pending, runs write deskew and then lets
       clients resume.
   * - Refresh block
     - With REFRESH set to true (the shipped model), a refresh at the
       postponement cap may start and end any number of times, at any time.
       While it lasts it closes the VBA to admission and to column commands
       and row sequences that have not started.

The addresses used in the model, and in the directed tests of section 5, are
given below.

.. list-table::
   :header-rows: 1
   :widths: 15 25 60

   * - Name
     - Address
     - Location
   * - X0
     - 0x0001_E000
     - PC0, VBA 7, bank 11, row 1, column 0
   * - X1
     - 0x0001_E080
     - PC0, VBA 7, bank 11, row 1, column 1
   * - M
     - 0x3FFF_E000
     - PC0, VBA 7, bank 11, maintenance row

Checks
------

A request is pending from its admission until its last column command is
issued. The checks below are made in every reachable state.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Check
     - Form
   * - Read data
     - Every read, client or maintenance, returns the value of the last
       write to its address admitted before it. Write data is a token that
       names the write, and the expected value is taken from a reference copy
       of memory updated at admission.
   * - One path per bank
     - No state has pending row and pending column requests on the bank. The
       column and row issue steps also assert it on receipt of the command.
   * - Claims
     - Claims of the two paths never stand at once, and only a queued head
       holds a claim.
   * - Training
     - No client request is pending while write deskew runs.
   * - Response order
     - R leaves by the return-buffer rule of the model itself, so its order is
       not checked independently. The model shows that the rule never stops
       progress.
   * - Deadlock
     - A state with unfinished work and no enabled step is an error (Rumur
       stuck detection). Every step except the quiescent one moves the state
       forward, so the state graph has no cycles and every run ends. Every
       state must also be able to reach quiescence (liveness).

The model has eight cover points (a client claim of each path, a claim by
the maintenance port, a maintenance request held by a claim, a row claim
standing over a pending column read at train_start, same-ID reads waiting on
order, two pending row requests and a column head waiting for space). Each must be reached for the run to pass.


Column scheduler model
======================

Contents
--------

The model is one pseudo-channel with three read entries, two write entries,
two banks and two rows. Requests go to three targets (bank 0 row 0, bank 0
row 1, bank 1 row 0), and each target is one 64-byte address. In every cycle
at most one request is admitted, to any target, while its queue has a free
entry, up to four requests per run. One rule is one controller cycle. The
constants of the model are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - Constant
     - Value
     - Meaning
   * - READ_ENTRIES, WRITE_ENTRIES
     - 3, 2
     - Queue entries
   * - REQUESTS
     - 4
     - Requests admitted per run
   * - T_RCD, T_RP, T_CCD
     - 2, 2, 2
     - Intervals in cycles
   * - HIT_CAP
     - 2
     - Hits served on a bank while an older miss waits
   * - WRITE_HIGH, WRITE_LOW
     - 2, 1
     - Write-drain watermarks
   * - WRITE_AGE_CAP
     - 24
     - Age at which a write is forced out
   * - MISS_CYCLES
     - 12
     - Admission to column command of a miss on a bank open at another row
   * - AGE_BOUND
     - 84
     - MISS_CYCLES x (2 x REQUESTS - 1)

Each cycle runs the steps below on the registers at the start of the cycle.

#. Stage 1 picks one candidate per bank from the tracker state one cycle old.
   The candidate is the oldest eligible row hit, otherwise the oldest
   eligible entry, with ACT when the bank is closed, PRE when it is open at
   another row and the close rule allows it, and RD or WR on a hit.
#. Stage 2 picks the oldest column command (RD, WR) and the oldest row command
   (ACT, PRE) among the candidates that are ready by the same one-cycle-old
   state. Each goes into its offer register if that register is free at the
   end of the cycle. Otherwise the pick is discarded and made again.
#. The command arbiter re-checks each offer against the current tracker
   state. A command that passes issues. A command that fails an interval is
   held. A command that the bank state has passed is withdrawn (section
   5.2). A PRE is also held in the cycle in which a column command issues to
   its bank.
#. The tracker, the device model and the one-cycle-old copy of the tracker are
   updated, the issued entry is freed and the new request is written.

An entry in either offer register is not eligible in either stage. An entry
is eligible when it is not blocked by a hazard (an older entry to its address
that is a write, or any older entry if it is itself a write) and the mode
allows it. Write mode holds while the write count is between the watermarks
after crossing the high one, or while no read is issuable. Reads are issued
in read mode, writes in write mode, and urgent entries in either (section
5.2). A bank serves the direction that alone has an eligible entry there,
and when both have one the directions take turns, the turn passing at each
column command of the served direction. The run of hits on a bank is
counted while the served direction's oldest eligible entry misses, and at
HIT_CAP that entry is picked and may close the bank over queued hits. ACT
opens the row of that direction's oldest eligible entry.

Checks
------

The checks below are made in every reachable state.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Check
     - Form
   * - Intervals
     - A device model with its own counters checks every command: RD and WR
       to an open bank at the entry's row after tRCD and tCCD, ACT to a
       closed bank after tRP, and PRE to an open bank.
   * - Read data
     - Every read returns the value of the last write to its address
       admitted before it.
   * - Issued once
     - Every pipeline register carries the entry's slot and allocation epoch,
       and an offer or candidate that names a freed or reallocated entry is an
       error. Admitted requests minus issued requests always equals the
       number of valid entries.
   * - Tracker
     - The tracker always agrees with the device model.
   * - Deadlock and livelock
     - An entry older than AGE_BOUND cycles is an error. Admissions are
       finite, so an entry that is never issued always reaches the bound.

The model has twelve cover points (the hit cap closing a bank over queued
hits, drain by watermark, forced writes in read mode, forced reads in write
mode, withdrawn column and row offers, a column offer held on an interval, a
PRE held behind a column command to its bank, requests admitted behind a
write or read of their address, and full read and write queues). Each must be
reached for the run to pass.


Decisions
=========

Admission model
---------------

The architecture leaves the points below open. Each was decided as stated.

#. Port 0 uses IDs 0 and 1 with two requests, and port 1 uses ID 0 with one.
   AXI order is per port, so port 0 covers the same-ID and different-ID
   cases and port 1 adds the collision between ports. A run with a second
   request on port 1 had explored 1.67 million states after four minutes
   without finishing, so it is left out.
#. Arbitration is a free choice among admissible heads. This includes every
   order that DWRR, the age cap and reservations can produce. Weights,
   deficits and the rule that a head waiting for queue space keeps its turn
   are not modeled.
#. The refresh block is on in the shipped model and may repeat, which
   adds one state bit. The run explores 573,996 states in 211 s with two
   threads. The blocked VBA is the only VBA of the model, so the block stops
   every admission while it lasts. Because blocks can repeat, a stuck state
   can always be left by a block's end, so deadlocks are caught by the
   liveness check rather than the stuck-state check, and the planted
   variants run with REFRESH false so that they stop on their deadlocks.
#. Exclusion is evaluated on pending requests, which are admitted requests
   whose last column command has not issued. A row sequence is one step.
   While it is pending no column command can reach the bank, so its columns
   need not interleave with anything.
#. Claims are evaluated after every step. A queued head that is held by
   exclusion and not by a claim places its claim at once. A claim stays until
   its claimer is admitted, whether or not the exclusion still holds, and
   with the fix of section 5.1 it is also removed at train_start.
#. The training drain waits for no pending request of any requester. Reads
   whose data is already in the return buffer do not hold it.
#. Write data is present at admission, as the architecture requires before a
   piece is offered, so B is sent at admission. R and B channel backpressure
   only delays responses and is not modeled.
#. Exclusion and claims do not depend on the row, so every row request
   goes to the 4 KB block that holds X0 and X1. Row and column traffic then
   also meet in data.
#. Requests may reach a port queue during training and wait there.
#. The expected value of a read is taken at its admission, because admission
   is the ordering point.

Column scheduler model
----------------------

The architecture leaves the points below open. Each was decided as stated.

#. Only the tracker state is one cycle old. Queue entries, hit counters, the
   drain flag and the offer registers are read as they are at the start of
   the cycle. Stage 2 uses the same one-cycle-old tracker state as stage 1.
#. There are two offer registers, one for column and one for row commands,
   so a held ACT or PRE does not stop column commands to other banks. This
   matches one column and one row command per controller cycle.
#. The stages do not stall. A pick that finds its offer register occupied is
   discarded and made again in the next cycle.
#. "The entry being offered is not re-selected" applies to both stages and to
   both offer registers. An entry in a stage-1 register may be picked again.
   The epoch check shows that no command is issued twice.
#. A read is issuable when it is valid and not blocked by a hazard.
#. In write mode reads are not issued unless urgent, and in read mode writes
   are not issued unless urgent.
#. A write is urgent when a younger read of its address waits on it or when
   it is older than the write age cap. A read is urgent when a younger write
   of its address waits on it (section 5.2).
#. The hit counter counts column commands to a bank while an older entry to
   another row of that bank is queued, and is cleared when the bank is
   precharged.
#. A PRE is not issued in the cycle in which a column command issues to its
   bank. This stands in for tRTP and tWR, which are not modeled.
#. AGE_BOUND allows each of the other requests one full miss service ahead
   of an entry and one re-open of the entry's row. MISS_CYCLES is the
   admission-to-issue time of a miss at the model's intervals (11 cycles),
   plus one.
#. The write age cap uses the same age counter as the AGE_BOUND check.


Results
=======

Both models and every counterexample variant are run by the command below,
which writes the generated C, the binaries and the logs into the build folder
and prints one line per run. Each verifier is built with
``cc -O2 -mcx16 -lpthread``.

.. code-block:: sh

   dv/murphi/run.sh build/murphi

The results of the full models, measured by ``dv/murphi/run.sh`` (the
``make model`` target), are given below. The run times were taken on an
eight-core machine shared with other jobs, so they are an upper figure, and
they varied by up to 16 s between runs. The limit for each model is five
minutes.

.. list-table::
   :header-rows: 1
   :widths: 22 14 16 16 12 20

   * - Model
     - Result
     - States
     - Rules fired
     - Time
     - Rumur deadlock mode
   * - admission.m
     - no error
     - 286,998
     - 942,333
     - 37 s
     - stuck
   * - col_sched.m
     - no error
     - 2,020,001
     - 2,447,192
     - 15 s
     - off (age bound)

Every cover point of both models is reached. The variants of section 5 are
also run, each with one rule set back to the plan as it stood, and each must
stop on its counterexample. They stop within a few seconds. The number of
states explored before the stop differs from run to run (from about 1,000 to
about 190,000 in the runs made), because the verifier runs several threads.
``run.sh`` reports them as expected counterexamples and fails if any of them
passes.


Counterexamples and rules
=========================

Each counterexample below comes from a model run on the rule as the
architecture stated it. The rule it led to is the default in the model, and a
constant of the model restores the earlier rule. Each becomes a directed
top-level test with the stimulus given.

Admission
---------

The counterexamples of the admission model are listed below.

.. list-table::
   :header-rows: 1
   :widths: 8 30 32 30

   * - No.
     - Failing case
     - Rule
     - Constant set false
   * - A1
     - A row claim placed before train_start is never removed, because its
       claimer cannot be admitted until training ends. Write deskew then
       waits on the claim, and training never ends.
     - At train_start every client claim is removed.
     - TRAIN_DROPS_CLAIMS
   * - A2
     - A client head that waits during training meets the column request of
       write deskew, is held by exclusion and places a row claim. The
       read-back of write deskew then waits on that claim.
     - While client admission is stopped, client heads place no claims.
       Claims are placed again once admission resumes.
     - TRAIN_IGNORES_HEADS

With both constants false (the rule as written) the model deadlocks as in A2.
With either one false it deadlocks as in that row, so both halves of the rule
are needed. The directed tests are as follows.

A1 test.
  Port 0, ARID 0, issues a 64-byte read of X1 (0x0001_E080). Port 1, ARID 0,
  issues RD_row of 0x0002_E000 (ARLEN 63, ARSIZE 64 bytes, ARUSER.row 1),
  which reaches the head of its PC0 queue while the read is pending. APB then
  writes train_start=1 before the read issues. Training must complete with
  init_done set, and the RD_row must complete afterwards with the data of row
  2 of VBA 7.

A2 test.
  Port 0, ARID 0, issues RD_row of 0x0001_E000 and 0x0002_E000, which fill
  the two row entries of VBA 7. Port 1, ARID 0, issues RD_row of 0x0003_E000,
  which waits at its head for row space. APB writes train_start=1 while it
  waits. Training must complete with init_done set, and all three RD_row
  must complete with their data.

Column scheduler
----------------

The counterexamples of the column scheduler model are listed below. All
requests are 64-byte requests on PC0, from one port and one ID, on
consecutive cycles as numbered, with the write watermarks of the model (high
2, low 1). In the top-level test, the write queue is instead filled to the
programmed high watermark with the writes shown.

.. list-table::
   :header-rows: 1
   :widths: 8 34 30 28

   * - No.
     - Failing case
     - Rule
     - Constant set false
   * - C1
     - Cycle 1 RD 0x0000_0000 (bank 0, row 0), cycles 4 and 5 WR
       0x0001_0000 (bank 0, row 1). The writes start a drain, which stops
       the read. They need bank 0 closed, and the close rule waits for the
       queued read hit on row 0, so nothing issues.
     - A queued hit keeps its row open only when the current mode can issue
       it, or when it is already offered.
     - CLOSE_BY_MODE
   * - C2
     - Cycle 1 RD 0x0000_0000, cycles 4 and 5 WR 0x0000_0000. The writes
       start a drain, and both wait on the older read by hazard, which the
       drain does not issue.
     - In write mode, a read that a younger write waits on by hazard is
       forced out, as a write is in read mode.
     - URGENT_READS
   * - C3
     - Cycle 1 WR 0x0000_0000, cycle 2 RD 0x0000_0000, cycle 3 WR
       0x0001_0000, cycle 5 RD 0x0001_0000, bank 0 closed at the start. The
       ACT for row 0 issues in cycle 4. In the same cycle stage 1, seeing
       bank 0 closed, picks the row-1 write with ACT, and stage 2 offers it
       on the same old state. The ACT to an open bank fails every re-check
       and is held, so the row command slot is blocked, bank 0 is never
       closed and the row-1 requests never issue.
     - An offer that the current bank state has passed (ACT to an open bank,
       PRE to a closed bank, a column command to a closed bank or to another
       row) is withdrawn and its entry returns to selection. The request
       stays queued. An offer that fails only an interval is held.
     - WITHDRAW_STALE

Each test must complete every request with the data of the last write
admitted before it, and the device model must report no interval violation.

Other findings
--------------

The findings below are not counterexamples of a stated rule, but the
specification and the tests need them.

#. Without the write age cap in the model, a write to bank 0 row 1 waited 48
   cycles while newer reads to row 0 closed its row twice, because its row
   was not kept open in read mode. The write age cap of the architecture
   bounds this and is in the model. A directed test should send one write
   followed by a stream of reads that miss on its bank and measure the write
   latency against the cap.
#. A row command offer is never held on an interval. Stage 2 sees the
   counters one cycle old and they only count down, so an offer is either
   legal, stale or held for one cycle behind a column command to its bank.
#. Stale row offers are frequent. When two entries of one bank need a row
   command, the second is picked and offered on the state from before the
   first issued, and is then withdrawn. Stage 1 also picks an ACT again in
   the cycle after the same entry's ACT issued, because it still sees the
   bank closed, and stage 2 then filters it. Both cost row-command slots but
   not correctness.
#. A check run on a copy of the column model with the RAW and WAR blocks
   removed also passed. With one candidate per bank, one column offer,
   oldest-first picks and the urgent rules, same-address order is kept even
   without those blocks. A second copy with all hazard blocks and urgent
   rules removed failed the read-data check after 729 states, so the check
   itself can fail. The hazard logic of the RTL therefore needs its own
   directed tests.
#. The rule that a head waiting for queue space keeps its DWRR turn was not
   modeled. The specification must state that a client stopped by training
   never holds the turn, or the maintenance port could wait for a turn that
   does not pass.


Limits
======

The admission model leaves out the items listed below.

* DWRR weights, deficits, turns, the age cap and per-port reservations
  (replaced by a free choice among admissible heads).
* The address mapper, partitions and the firewall, burst splitting, the W
  channel, write-buffer allocation and return-buffer slot counts.
* Pseudo-channel 1, other VBAs and bank 15 of VBA 7. With one VBA, a second
  bank does not change any exclusion or claim.
* Reset, AXI and APB backpressure, and more than three client requests, one
  drift probe and one training run.

The column scheduler model leaves out the items listed below.

* tRAS, tRC, tRTP, tWR, tRTW, tWTR, tRRD, tFAW, bank groups and command
  phases. Only tRCD, tRP and tCCD are modeled.
* The row path and refresh as users of a bank, so the close rule is only
  exercised for another column request.
* Read-modify-write, ECC, write data timing, port reservations and the
  second pseudo-channel.
* More than four requests per run, more than three targets and queue sizes
  above three reads and two writes.
