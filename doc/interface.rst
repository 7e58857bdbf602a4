.. ============================================================================
.. interface.rst : Courante-HBMC interface specification
.. ============================================================================

#######################################
Courante-HBMC interface specification
#######################################

.. sectnum::

.. contents::
   :local:
   :depth: 1

Overview
========

Courante-HBMC controls one stacked-DRAM channel of two pseudo-channels (PC0
and PC1). Four AXI4 slave ports of 512 bits carry client traffic, an APB slave
on its own clock configures the block, and each pseudo-channel ends at a
decoded-command PHY interface with two command phases per controller cycle.
This document specifies everything that is seen at these ports and in the
registers. It is the reference that the testbench and the transaction-level
reference model are written from. The microarchitecture is described in the
Courante-HBMC architecture document.

The block accepts two kinds of requests. A 4 KB row request (RD_row or
WR_row) covers one row of one virtual bank, and a 64-byte column request
covers one burst. Every AXI burst is classified at the port and split into
such requests. A per pseudo-channel arbiter admits requests from the four
ports and from the internal maintenance requester by weighted round robin,
and admission is the point at which requests are ordered. Data is protected
by a (72,64) SECDED code over every 64-bit word.

Clocks and resets
=================

The block has two clock domains. Each has its own synchronous active-low
reset.

.. table:: Clock domains

   ========== ========= =========== =========================================
   Clock      Reset     Frequency   Logic
   ========== ========= =========== =========================================
   i_clk      i_rst_n   533 MHz     AXI ports, arbiters, back ends, registers
   i_pclk     i_prst_n  533 MHz max APB slave side of the register bridge
   ========== ========= =========== =========================================

The two clocks are asynchronous, and i_pclk may run at any frequency up to
533 MHz, slower than or equal to i_clk. The limit holds the payload rule of
the bridge handshake, because the transfer fields and the response cross
beside its synchronizers and the constraints check that they settle within
one period of the receiving clock with i_pclk at 533 MHz, which covers every
slower i_pclk and no faster one.

The DRAM command clock tCK is one command phase, half a controller cycle
(0.938 ns at 533 MHz). A command in controller cycle c and phase p (0 or 1)
is at tCK time 2c + p. Timing registers are programmed in tCK, except RD_LAT,
which is in controller cycles.

Resets are specified in section `Resets`_.

Ports
=====

All ports are synchronous to i_clk except the APB group, which is synchronous
to i_pclk. The types are those of the package cou_pkg. Per-port AXI signals
are packed arrays indexed by port (0 to 3), and PHY signals are indexed by
pseudo-channel and, for commands, by phase.

Clocks and resets
-----------------

.. table:: Clock and reset ports

   ========== ===== ====== ======================================
   Port       Dir   Width  Description
   ========== ===== ====== ======================================
   i_clk      in    1      Core clock
   i_rst_n    in    1      Core reset, synchronous, active low
   i_pclk     in    1      APB clock
   i_prst_n   in    1      APB reset, synchronous, active low
   ========== ===== ====== ======================================

AXI ports
---------

Each of the four ports is an AXI4 slave with the signals below, per port.
Exclusive access, AxLOCK, AxCACHE, AxPROT, AxQOS and AxREGION are not
supported and have no signals.

.. table:: AXI signals of one port

   ================ ===== ====== =================================================
   Port             Dir   Width  Description
   ================ ===== ====== =================================================
   i_axi_awvalid    in    1      Write address valid
   o_axi_awready    out   1      Write address ready
   i_axi_awid       in    6      Write ID
   i_axi_awaddr     in    30     Channel-local byte address
   i_axi_awlen      in    8      Burst length minus one
   i_axi_awsize     in    3      Bytes per beat, 2^AWSIZE (0 to 6)
   i_axi_awburst    in    2      FIXED (0), INCR (1), WRAP (2)
   i_axi_awuser     in    1      Row hint
   i_axi_wvalid     in    1      Write data valid
   o_axi_wready     out   1      Write data ready
   i_axi_wdata      in    512    Write data
   i_axi_wstrb      in    64     Byte strobes
   i_axi_wlast      in    1      Last beat of the burst
   o_axi_bvalid     out   1      Write response valid
   i_axi_bready     in    1      Write response ready
   o_axi_bid        out   6      Write response ID
   o_axi_bresp      out   2      OKAY (0) or SLVERR (2)
   i_axi_arvalid    in    1      Read address valid
   o_axi_arready    out   1      Read address ready
   i_axi_arid       in    6      Read ID
   i_axi_araddr     in    30     Channel-local byte address
   i_axi_arlen      in    8      Burst length minus one
   i_axi_arsize     in    3      Bytes per beat
   i_axi_arburst    in    2      Burst type
   i_axi_aruser     in    1      Row hint
   o_axi_rvalid     out   1      Read data valid
   i_axi_rready     in    1      Read data ready
   o_axi_rid        out   6      Read ID
   o_axi_rdata      out   512    Read data
   o_axi_rresp      out   2      OKAY (0) or SLVERR (2)
   o_axi_rlast      out   1      Last beat of the burst
   ================ ===== ====== =================================================

APB port
--------

The APB slave follows APB3 with PSLVERR. Registers are 32 bits wide at
word-aligned byte addresses. Every access is either accepted or answered with
PSLVERR, and PREADY may be held low for several cycles while the transfer
crosses into the core domain. i_pclk runs at up to 533 MHz.

.. table:: APB signals

   ================ ===== ====== ================================
   Port             Dir   Width  Description
   ================ ===== ====== ================================
   i_apb_psel       in    1      Select
   i_apb_penable    in    1      Enable (access phase)
   i_apb_pwrite     in    1      Write
   i_apb_paddr      in    12     Byte address, bits [1:0] ignored
   i_apb_pwdata     in    32     Write data
   o_apb_prdata     out   32     Read data
   o_apb_pready     out   1      Ready
   o_apb_pslverr    out   1      Error
   ================ ===== ====== ================================

PHY command interface
---------------------

Each pseudo-channel has two command phases per cycle. All PHY outputs are
registered.

.. table:: PHY command signals, per pseudo-channel and phase

   ================== ===== ====== =========================================
   Port               Dir   Width  Description
   ================== ===== ====== =========================================
   o_phy_cmd_valid    out   1      A command is in this phase
   o_phy_cmd_kind     out   4      Command (table `Command encoding`_)
   o_phy_cmd_bank     out   4      Bank, or mode register number for MRS
   o_phy_cmd_row      out   14     Row, or opcode for MRS
   o_phy_cmd_col      out   5      Column (64-byte burst within the page)
   o_phy_cmd_probe    out   3      Probe-tap set of a RD or WR, 1 to 4, or 0
                                   for the main taps
   ================== ===== ====== =========================================

.. table:: PHY data signals, per pseudo-channel

   =================== ===== ====== ==============================================
   Port                Dir   Width  Description
   =================== ===== ====== ==============================================
   o_phy_wdata_valid   out   1      A write burst is presented this cycle
   o_phy_wdata_phase   out   1      Phase at which the burst starts
   o_phy_wdata         out   576    Eight words of 64 data and 8 check bits
   o_phy_wmask         out   8      Word w is not written when bit w is 1
   i_phy_rdata_valid   in    9      Lane l of a read burst is presented
   i_phy_rdata         in    576    Read burst, lanes valid as flagged
   =================== ===== ====== ==============================================

.. table:: PHY control signals, one set for the channel

   ================= ===== ====== ===============================================
   Port              Dir   Width  Description
   ================= ===== ====== ===============================================
   o_phyctl_valid    out   1      One update in this cycle
   o_phyctl_pc       out   1      Pseudo-channel
   o_phyctl_sel      out   3      GATE (0), RD_MAIN (1), RD_PROBE (2),
                                  WR_MAIN (3), WR_PROBE (4), VREF (5),
                                  COMMIT (6)
   o_phyctl_index    out   7      Lane 0 to 8 for GATE, DQ bit 0 to 71 for taps
   o_phyctl_value    out   8      Gate offset (0 to 7), tap (0 to 63) or Vref.
                                  For RD_PROBE and WR_PROBE, [5:0] is the tap
                                  and [7:6] the probe-tap set minus one
   ================= ===== ====== ===============================================

The PHY control outputs are registered like the command and data outputs.

Interrupt
---------

o_irq is high while any bit of IRQ_STATUS is set with its IRQ_ENABLE bit. It
is a level output in the core domain.

Address map
===========

AXI addresses are channel-local byte addresses of 30 bits (1 GB). A virtual
bank (VBA) is a pair of physical banks in different bank groups, and a 4 KB
aligned block is one row of one VBA.

.. table:: Address fields

   ========= ================================================
   Bits      Field
   ========= ================================================
   [5:0]     Byte within the 64-byte burst
   [6]       Member of the bank pair (0 = bank A, 1 = bank B)
   [11:7]    Column, the burst within the 2 KB page
   [12]      Pseudo-channel
   [15:13]   Virtual bank v
   [29:16]   Row
   ========= ================================================

VBA v pairs bank A = {v[2], 0, v[1:0]} with bank B = A + 4, so the physical
bank of an address is {addr[15], addr[6], addr[14:13]}. The bank group is
bank[3:2]. Consecutive 4 KB blocks rotate over the pseudo-channels and then
over the VBAs.

The maintenance region is row 16383 of VBA 7 in each pseudo-channel, the byte
addresses 0x3FFF_E000 to 0x3FFF_FFFF. It holds training and drift patterns.
Only the maintenance requester reaches it, and client accesses to it are
refused (section `Firewall and illegal bursts`_). Its contents are not
preserved across a core reset.

Each 64-bit word w (0 to 7) of a 64-byte burst is AXI bytes 8w to 8w + 7 and
is stored with its own 8-bit SECDED check byte.

AXI transactions
================

Bursts and pieces
-----------------

The ports accept INCR, WRAP and FIXED bursts of AxSIZE 0 to 6 with narrow
transfers on the byte lanes given by the address, as AXI4 defines. A burst
never leaves its 4 KB block, so it lies in one pseudo-channel and one VBA.

Every burst is split into pieces. A piece is a maximal run of consecutive
beats whose addresses fall in one 64-byte block, and it becomes one 64-byte
column request. A WRAP burst that starts inside a 64-byte block returns to
that block after wrapping, so that block gives two pieces. A FIXED burst is a
single piece.

A write piece merges the strobed bytes of its beats in beat order, so a later
beat overwrites an earlier one where both are strobed. A read piece reads its
block once and serves every beat of the run from it. The RDATA of a read beat
is the whole 64-byte block, so the lanes that the beat does not address carry
the block's other bytes.

Row requests
------------

A read burst is a row read (RD_row) when all of the following hold: ARUSER[0]
is 1, the address is 4 KB aligned, ARLEN is 63, ARSIZE is 6 and ARBURST is
INCR. A write burst is a row write (WR_row) under the same conditions on the
AW channel. Every other burst is column traffic.

A row write whose data has any partially strobed 64-bit word (some but not
all of its eight strobes set) is demoted to 64 column writes once all its
data has arrived. Fully unstrobed words are not written in either case.

A row request is executed as one fixed command sequence on its VBA, in the
pseudo-channel of its address. Beat i (0 to 63) of the request is the 64-byte
block at offset 64 i of the 4 KB block, in bank A when i is even and bank B
when i is odd, at column i / 2 (rounded down). The sequence at the PHY is the
following:

* ACT to bank A with the row of the request (ACT A).
* ACT to bank B with the same row (ACT B), at least tRRDS after ACT A.
* 64 column commands (RD for a row read, WR for a row write) in beat order,
  A0, B0, A1, B1, up to A31 and B31. A31 and B31 are RDA or WRA, and no other
  column command of the sequence carries auto-precharge.

The first column command is issued at a time ts (section `Command timing`_)
no earlier than both ACT A + tRCDRD and ACT B + tRCDRD - tCCDS, measured from
the times at which the two activates were actually issued (tRCDWR for a row
write). Once the first column command has been issued, no other column
command is issued on the pseudo-channel until the last one of the sequence,
and the sequence's column commands go out one per cycle while the intervals
allow. Row-class commands of other requests, including the ACTs of the next
row sequence, can be issued between them.

Row requests are not executed in admission order. Two row requests to the
same 4 KB block of which at least one is a row write keep the order given in
section `Ordering`_, and any other two row requests, of one VBA or of
different VBAs, may be executed in either order. ACT A of a sequence is
issued at least tR2RS after ACT A of the previous sequence on the same VBA
when that one was a row read, or tW2WS when it was a row write. A row
request can start when all of the following hold:

* its VBA is not held by refresh and its spacing has elapsed,
* no column request to either bank of its VBA is pending, counted from
  admission to the last column command of that request,
* no column head waits for its VBA (below), unless the request holds the
  aged-row token or the token holder must follow it in block order,
* every row request that it must follow in block order (section
  `Ordering`_) has started,
* for a client row read, its port can reserve return space for it (section
  `Outstanding bursts and flow control`_),
* training is not running.

A column head waits for its VBA when it is a column request at the head of
its port's queue on the pseudo-channel, its class is Owned VBA (section
`Quality of service`_), and it would be eligible or waiting for space if the
row path did not own its VBA and no row request held the aged-row token
there. Once the ownership ends it goes on waiting while its class is
Eligible or Waiting for space, until it is admitted. Such a head counts as a
pending column request of the VBA for the choice of further rows there, so
a chain of rows on one VBA never keeps it waiting. This holds for the
maintenance requester and for background requesters too.

A head that waits for its VBA never waits for a row of that VBA itself. A
head held by block order waits for a queued row of its own 4 KB block, so it
does not count. A head that lacks queue space waits only for column entries
to retire, and an eligible head, weighted or background, is admitted
without any row request being chosen (section `Quality of service`_).

A row request is chosen when the row command generator takes its sequence,
and it starts when ACT A of that sequence is issued. The row path owns its
VBA from the choice to the last column command of the sequence. A choice is
returned to the queue before ACT A is issued when refresh closes the VBA, or
when a column request to the VBA was admitted in the cycle of the choice. The
row request then keeps its age, has not started and no longer owns the VBA,
and it can be chosen again by the same rules. Once ACT A is issued the
choice is final. The choice among the row requests of a pseudo-channel that
can start follows one total order, and the first request in it is taken:

#. the row request that holds the aged-row token of the pseudo-channel
   (section `Quality of service`_), or while it must follow another row in
   block order, the oldest such row,
#. a row read promoted by a 64-byte read of its port (section
   `Outstanding bursts and flow control`_), or a row that a promoted row
   read must follow in block order, the older first,
#. a requester with round credit left before one without (below),
#. the larger weight (QOS_WEIGHT) first,
#. age, the older first.

The weighted round gives every requester a round credit of as many
sequences as its weight on the pseudo-channel. Each chosen sequence takes
one from its requester's credit while any is left, and a requester without
credit is chosen all the same when no row that can start has credit. A
round ends with a choice made while no row request that can start has
credit left, and every requester then gains its weight again, keeping at
most one round unused (a credit of twice the weight). A lowered weight
clamps the credit at once, and a requester of weight 0 never has credit.
Rows of one VBA are therefore chosen by weight like rows of different VBAs,
so a heavy port's rows never queue behind a lighter port's rows on a shared
VBA, and there is no limit on the number of row requests queued for one
VBA.

The data read or written and the responses are the same as for 64 column
requests to the blocks of the row request.

A row request and a column request that meet on a VBA are ordered as
section `Ordering`_ gives. A row request issues ACT A after the last column
command of every column request to either bank of its VBA that is pending
when it is chosen, and a column request admitted while the row path owns the
VBA issues its commands after the last column command of the sequence.
Between sequences the command arbiter chooses between the row path and the
column path.
A refresh that closes a VBA never interrupts a sequence whose ACT A has been
issued. Such a sequence runs to its end first.

Outstanding bursts and flow control
-----------------------------------

Each port accepts up to 32 outstanding read bursts and 32 outstanding write
bursts into its burst tables, and holds up to two more of each in a two-entry
AR buffer and a two-entry AW buffer in front of them. A read burst is
outstanding from the AR handshake to its last R beat, and a write burst from
the AW handshake to its B handshake. A read burst leaves its table entry when
its last beat enters the R output queue, which holds three beats, so bursts
whose data waits there no longer count against the table. A port therefore
has at most 37 read bursts outstanding (32 in the table, three in the R
output queue and two in the AR buffer), a figure reached with single-beat
reads while RREADY is low, and at most 34 write bursts.

Each port owns a return buffer of two banks of 128 slots of 64 bytes, one bank
per pseudo-channel. A read burst leaves the AR buffer when a burst-table entry
is free, whatever the return space. Return space is reserved when a read
starts on the device:

* a column read reserves its slot when it is admitted,
* a row read reserves its 64 slots when it starts, at the issue of ACT A of
  its sequence,
* a maintenance read uses no return space.

The reads of a port reserve in the port's request order on each
pseudo-channel, with one exception given below. Let W be the number of row
reads of a port admitted to a pseudo-channel that have not started, and F
the port's free slots there. A row read is not chosen while an older row
read of its port to the same pseudo-channel has not started, nor while its
port has fewer than 64 free slots there. The 64 slots found free at the
choice stay free until the row read starts, because the reads that reserve
ahead of it leave them. A column read whose port has no
free slot on its pseudo-channel is not admitted. A slot is free again once
its beat has been sent on R.

A column read is not admitted while W is above 0, unless its ID has no older
read that has not started, counting the row reads of its port and ID on
both pseudo-channels. Such a column read may reserve ahead of its port's
row reads that have not started while the space left still covers 64 slots
for each of them, that is while 64 x W is at most F - 1.

A column read that has reached the head of its port's queue while its ID
has an older row read that has not started promotes the oldest such row
read until it starts, together with every row read of its port that is
ahead of that row read in the port's request order on its pseudo-channel
and has not started. A promoted row read is chosen ahead of the weighted
round (section `Row requests`_). A column read whose ID has no older row
read that has not started promotes nothing, because it may reserve ahead
instead.

A row read head is admitted only while 64 x W is at most F, so a port whose
return space is full holds at most one admitted row read that cannot start
on each pseudo-channel. While 64 x W exceeds F, the youngest of those W row
reads is parked. A row read head that would be parked once admitted,
because 64 x (W + 1) exceeds F, is admitted only while fewer than two of the
four row read entries of its pseudo-channel hold parked row reads, so at
least two entries are always left to row reads that can start. A parked row
read holds no VBA, and no request of another port waits for it (section
`Ordering`_). A row read that is not parked stays so until it starts,
because a column read reserves ahead of it only while its 64 slots stay
covered.

Each port also owns 64 slots of 64 bytes in each pseudo-channel's write
buffer. A write burst takes one slot per piece when it leaves the AW buffer,
and waits there until its slots are free. AR or AW is held off while both
entries of its buffer are taken. A port never waits for another port's
data, so a port that withholds its W data holds up only its own writes.

The W beats of a burst are accepted only from the cycle after its AW
handshake. W bursts follow AW order.

A row write holds the 64 write-buffer slots that its burst took at
acceptance, and a row read the 64 return-buffer slots that it reserved when
it started. Slots are returned as their beats complete.

Responses
---------

R beats of one ID are returned in AR order. Beats of different IDs may be
returned in any order, but once the first beat of a burst has been sent the
burst runs to RLAST without beats of other bursts in between. The first beat
of a burst is sent only once every piece of the burst has been admitted. A port sends
one R beat per cycle while RREADY is high and the data of the next beat is
back in its return buffer, so a burst whose data has all returned goes out
back to back.

A 64-byte read that reserved ahead of an older row read of another ID
(section `Outstanding bursts and flow control`_) may therefore be returned
before it. A 64-byte read behind a row read of its own ID that has not
started is returned after that row read's last beat, and its wait includes
that row read's, which it shortens by promoting it.

B responses of one ID are returned in AW order, and different IDs may pass
each other. B is sent only after WLAST has been accepted and every piece of
the burst has been admitted.

The responses are listed below.

.. table:: Response codes

   =========================================== ========= =======================
   Condition                                   Response  Data
   =========================================== ========= =======================
   Normal                                      OKAY      Block contents
   Uncorrectable ECC error in the beat's block SLVERR    Each word decoded
                                                         alone. Uncorrectable
                                                         words as read, others
                                                         corrected
   Firewall or illegal burst (read)            SLVERR    Zero, every beat
   Firewall or illegal burst (write)           SLVERR    W data dropped
   =========================================== ========= =======================

The ECC response applies per R beat, to every beat of the piece whose block
had an uncorrectable word (section `Data integrity`_). A write is always
answered OKAY unless it is refused by the firewall, because its ECC status is
not known when B is sent.

Firewall and illegal bursts
===========================

Each port has a partition, set by its PARTITION register, made of a
pseudo-channel mask and an inclusive bank range (bank_lo to bank_hi). At
reset every partition covers both pseudo-channels and banks 0 to 15.

A column burst is inside its port's partition when its pseudo-channel is in
the mask and the bank of every piece is in the range. A row burst is inside
only when both banks of its VBA are in the range. A burst that touches the
maintenance region is outside for every client port.

The following bursts are illegal and are treated as outside:

* a burst that crosses a 4 KB boundary,
* a WRAP burst with a length other than 2, 4, 8 or 16 beats, or whose start
  address is not aligned to AxSIZE,
* a FIXED burst of more than 16 beats,
* an AxSIZE above 6.

The decision is made once, at the AR or AW handshake, for the whole burst. A
read burst outside gets SLVERR with zero data on every beat. A write burst
outside has its W beats accepted and dropped, and then gets B with SLVERR.
None of an outside burst reaches a request queue or the PHY. An outside burst
still counts as outstanding and keeps its place in the ID order of its port.

Ordering
========

Admission by the arbiter of a pseudo-channel is the point at which requests
are ordered, except that a row read takes its place against the requests of
other ports when it starts. Two requests meet when they touch
the same 64-byte block or the same bank. Each 64-byte column request is
atomic with respect to every other request. The outcomes are listed below.

.. table:: Outcomes where requests meet

   ======================================= ====================================
   Case                                    Outcome
   ======================================= ====================================
   Same port, same ID, reads               R in AR order
   Same port, same ID, writes              B in AW order, pieces admitted in AW
                                           order, so the later write wins
   Same port, same ID, reads on both       Pieces admitted in AR order across
   pseudo-channels                         both pseudo-channels
   Same port, different IDs                Order of responses is free
   Same port, read and write channels      Order is free. A read issued after
                                           the B of a write sees that write
   Different ports, same block             Admission order, which is free,
                                           with a row read placed at its
                                           start. The later write's bytes
                                           win and a read sees the writes
                                           placed before it
   Read after B of a write, any port       The read sees the write, or a write
                                           admitted after it
   Row and column request, same VBA        A column request admitted before
                                           the row starts is served first,
                                           except the block cases below
   Queued row read and a write of another  The write is admitted and done
   port (column write or WR_row), same     first. The row read starts after
   4 KB block                              the write's last column command and
                                           returns the new data
   Queued row read and a write of the      Admission order. The write waits at
   same port, same 4 KB block              admission until the row read's last
                                           column command
   Queued WR_row and a column request,     Admission order. The column request
   same 4 KB block                         waits at admission until the row's
                                           last column command
   Two row requests, same 4 KB block, one  The WR_row admitted first is done
   or both a WR_row                        first. A row read starts after
                                           every queued WR_row of its block
   Two row reads, or row requests to       Order is free. The row choice of
   different blocks of one VBA             section `Row requests`_ decides
   Row read holding the aged-row token     The write waits at admission until
   and a write, same 4 KB block            the row read's last column command
   Maintenance and client, same bank       Admission order under the same
                                           exclusion rules. Addresses never
                                           overlap
   Read-modify-write and any request       Atomic. Requests admitted after it
                                           see the merged word
   ======================================= ====================================

Inside a pseudo-channel the column path orders read after write, write after
read and write after write on one 64-byte block in admission order. Pieces of
one port to one pseudo-channel are admitted in the port's own order, which is
AR order for reads and AW order for writes. Read pieces of one port and one
ID are admitted in AR order across both pseudo-channels, so a piece waits
until every piece of the older bursts of its ID has been admitted. The
relative order of a port's reads and writes to one pseudo-channel is free.

A row request that has been admitted and has not started holds no bank, so
column requests to its VBA are admitted and served ahead of it. The block
order of a 4 KB block is kept by the rules below, in which a row request is
queued from its admission to its last column command.

* A write of a port, column write or WR_row, that overlaps the block of a
  queued row read of the same port waits at admission until that row
  read's last column command.
* A column request that overlaps the block of a queued WR_row waits at
  admission until that row's last column command.
* While a row read holds the aged-row token, a write of any port that
  overlaps its block waits at admission until the row read's last column
  command.
* A WR_row must follow every older queued WR_row of its block, and a row
  read must follow every queued WR_row of its block, in the row choice of
  section `Row requests`_.

A row is chosen only while no column request to its VBA is pending, and its
choice is returned if a column request to the VBA is admitted in the cycle of
the choice, so a row read placed at its start returns every write admitted to
its block before that cycle. A request waits for a row read of another port that has not
started only while that row read holds the aged-row token, which a row read
that cannot reserve return space never takes, so a port that stalls its R
channel never holds another port's requests.

Quality of service
==================

Each pseudo-channel has a weighted round-robin arbiter over five requesters:
ports 0 to 3 and the maintenance requester (4). It admits at most one request
per cycle. The deficits are kept for the channel, one per requester, and are
charged by admissions on either pseudo-channel, so a port whose requests fall
unevenly on the two pseudo-channels keeps its share of the channel.

* A column request costs 1 and a row request costs 64 (data beats). The cost
  of each admission is subtracted from the requester's deficit.
* A head is eligible when it is valid and none of the holds of the table
  below applies to it. It is covered when the deficit is at least its cost.
* One weighted requester holds the turn. A visit of the turn holder lasts
  while its head is eligible, covered and has queue space, for at most as
  many admissions as its weight, and ends after a row request. The turn then
  passes to the next requester in index order. When the holder cannot be
  admitted, the next requester in index order that can is admitted and takes
  the turn.
* When no eligible weighted head with queue space is covered, the next one in
  the same order is admitted all the same and its deficit goes below zero.
  Admission is therefore never idle while a weighted head could be admitted,
  and the debt is repaid from later refills.
* A refill happens in a cycle in which a weighted requester has a head in
  class 9, 10 or 11 of the table below on either pseudo-channel, no such
  weighted head on either pseudo-channel is covered, and no weighted
  requester that was admitted a row request in the last 4 cycles still has
  a deficit of at least 64. A row read held by class 10 therefore never
  lets a refill clip the deficit that covers it. At a refill every weighted
  requester's deficit grows by its weight times the quantum, or by the
  deficit cap if that is smaller, and the result is capped at the deficit
  cap.
* The turn holder is the first covered weighted requester with an eligible
  head, counting from the turn.
* A requester whose head request lacks queue space keeps its turn, because
  space frees by itself. A head that is not eligible does not keep its
  turn.
* A weight of 0 marks a background requester, served only when no weighted
  requester is eligible. A weighted head that waits for queue space is not
  eligible, so it never holds a background head back. While the turn holder
  waits for space, a background head is admitted under the same limit as a
  weighted one, into another queue or into an entry that it may take by its
  own right (below).
* A head that has waited at the head of its queue longer than the age cap is
  admitted ahead of the round, and its cost is still charged, so its deficit
  may go negative. An age cap of 0 disables this.
* A new weight takes effect at the requester's next refill, with its deficit
  clamped to the new cap, and sets the length of its next visit.
* Each requester has reserved entries in each column queue (QOS_RESERVE). A
  requester may take a free entry by its own right while it holds no entry of
  that queue or is under its reservation, and otherwise while the free
  entries exceed the other requesters' unused reservations.

Every requester can therefore enter an idle queue, and no setting of the
reservations keeps a requester out of a queue for good. While the
reservations are unchanged, the free entries cover the unused reservations,
less the amount by which the reservations add up to more than the queue and
less one entry for each requester with a reservation of 0 that holds
entries of the queue. Reservations are therefore met in full while they add
up to at most the queue's entries (64 reads, 32 writes) and every requester
reserves at least one entry, as at the reset values.

Each head falls in exactly one class, checked in the order of the table
below. The first class that applies decides, and only a head of the last
class is eligible.

.. table:: Classes of a head request

   ===== ================== ===================================================
   Order Class              Condition
   ===== ================== ===================================================
   1     Stopped            Training runs and the head is a client request
   2     Refresh hold       Its VBA is held by refresh at the postponement cap
   3     Owned VBA          Column request, and the row path owns its VBA
   4     Block order        Write (column write or WR_row) overlapping the
                            4 KB block of a queued row read of its own port,
                            or column request overlapping the block of a
                            queued WR_row, of the same pseudo-channel
   5     Token              Column request to the VBA of the aged-row token
                            holder, or write overlapping the block of a row
                            read that holds it
   6     ID order           Read piece whose port has an older read burst of
                            the same ID with a piece not yet admitted
   7     Return order       Column read whose port has an admitted row read
                            on the pseudo-channel that has not started,
                            unless its ID has no older read that has not
                            started and 64 x W is at most F - 1
   8     Return space       Column read whose port has no free slot on the
                            pseudo-channel, row read head with 64 x W above
                            F, or row read head with 64 x (W + 1) above F
                            while two row read entries of the
                            pseudo-channel hold parked row reads (section
                            `Outstanding bursts and flow control`_)
   9     Waiting for space  Lacks a queue entry. Keeps the turn
   10    Row entry kept     Row read of a client port while at least one
                            row read entry of the pseudo-channel is free
                            and the free entries are no more than the
                            ports ahead of it that need one (below),
                            unless it has been held by this class for
                            ROW_KEEP_LIMIT cycles or has waited longer
                            than the age cap. Does not keep the turn
   11    Eligible           None of the above
   ===== ================== ===================================================

A queued row request that has not started holds no bank and holds no
request at admission except by classes 4 and 5. The maintenance requester
follows the same rules, and its reads need no return space.

Class 10 keeps the row read entries of a pseudo-channel for the ports that
rank ahead in the row round (section `Row requests`_), because the waiting
rows of lighter ports would otherwise take the entries that the next choices
of the round need. Another client port q needs an entry ahead of port r when
all of the following hold:

* q ranks ahead of r in the order of the row choice, that is q has round
  credit left on the pseudo-channel and r has none, or both or neither have
  credit left and q has the larger weight,
* q has no row read in the row queue of the pseudo-channel that has not been
  chosen,
* the head of q on the pseudo-channel is a row read in class 9 or 11.

A head is never held by class 10 while an entry is free and no port ahead
of it needs one, so the port that ranks first among those with such a head
is never held. A head in classes 1 to 8 never counts as needing an entry,
because a head that waits for the other pseudo-channel could then hold
heads of this one that its own wait depends on. A head held by class 10
does not count either, because the ports ahead of it that hold it back
already count for the ports behind it.

A head is held by class 10 for at most ROW_KEEP_LIMIT cycles, 128 cycles,
counted over the cycles in which the class applies to it. From then until
it is admitted the class no longer applies to that head, which takes the
next class of the table that applies. A head that has waited at the head of
its queue longer than the age cap is never held by class 10, so it is
admitted ahead of the round as any other aged head. Without the limit, a
lighter port's row read, and the requests of its port behind it, could wait
for every credited choice of the ports ahead.

The class is decided from the state of the previous cycle: the round
credits, the weights, the classes of the heads, and the row reads that the
row command generator reported as waiting, which it takes from its queue one
cycle earlier still. A row read admitted to q in the last three cycles
counts as waiting. The free entries are those of the current cycle.

Each pseudo-channel has one aged-row token. The age of a row request counts
the cycles since its admission in which its port can reserve return space
for it, which for a client row read are the cycles in which it is not
parked, and every cycle for a row write or a maintenance row. In every cycle
in which no row request holds the token, it goes to the earliest admitted
row request of the pseudo-channel whose age has reached ROW_AGE, unless a
column head waits for that request's VBA (section `Row requests`_). The
token then stays free until that head has been admitted, so a column head
that waits for its VBA never waits for a token that was taken after it
began to wait. A parked row read
neither takes the token nor keeps it. The holder keeps the token until its
sequence is chosen. While a row request holds the token, no column request
to its VBA is admitted, and while a row read holds it, no write to its block
is admitted, so the requests already there drain and the row can start. A
ROW_AGE of 0 gives the token to the earliest admitted row request that can
take it, whatever its wait. While training runs no row request holds the
token, because no row is chosen then and a held token would stop the
maintenance requests to its VBA. The holder drops it when training starts,
and ages keep counting.

The row command generator chooses among the other row requests by the total
order of section `Row requests`_, so a heavily weighted port's rows pass a
backlog of lighter ports' rows on any VBA.

In each column scheduler, a request older than the write age cap
(WR_AGE_CAP) is urgent, whether read or write, and its direction is served
after the current batch ahead of the write watermarks. The reset value of
256 cycles keeps a read that waits behind a stream of writes well inside the
600-cycle latency target. Once a direction has issued its first column
command it keeps the data bus for 8 cycles (the batch) before an urgent
request of the other direction turns it.

A column write becomes urgent WR_AGE_CAP + 4 cycles after its admission, the
4 cycles being the admission, queue entry and selection registers. Once a
write is urgent and no write admitted before it to its pseudo-channel is
still queued, its first command (WR or WRA, or the RD of its
read-modify-write) is on the PHY command interface within the sum of the
terms below. Timings are in tCK and each term is rounded up to whole
controller cycles.

.. table:: Urgent-write bound

   ================================ =============================================== ========
   Term                             Cycles                                          Default
   ================================ =============================================== ========
   Read batch in progress           (WL + 2 + tWTR) / 2 + 8 + 1                     19
   Turn to write                    tRTW / 2 + 2                                    6
   Capped hit run on its bank       (63 + HIT_CAP) x tCCDL / 2                      158
   Close and open of its row        (max(tRTP, WL + 2 + tWR) + tRP + tRCDWR) / 2    27
   Second read batch and turn       (WL + 2 + tWTR) / 2 + 8 + 1 + tRTW / 2 + 2      25
   Total                                                                            235
   ================================ =============================================== ========

The read batch term is the turn from writes to reads, the batch's first read
and its 8 cycles. The turn to write includes the offer register and the PHY
output register. The capped run ends after HIT_CAP column commands on the
bank and the older reads of other banks picked ahead of them, which are at
most 63 because the read queue holds 64 entries. A second
read batch and turn are counted because the write's row can open after the
write batch that closed it has ended.

A forced refresh batch of the write's VBA in that time adds B + tRFCpb / 2
cycles (section `Refresh`_), and every other REFPB issued on the
pseudo-channel in that time adds one cycle. A row sequence on the write's
VBA and training stop column commands to its banks and are not covered by
the bound. At the reset values a write that is the oldest queued write of
its pseudo-channel is therefore issued within 256 + 4 + 235 = 495 cycles of
its admission when no refresh batch meets it.

A column request is eligible to be served in the mode of its direction, and
in either mode once it is urgent. A bank serves the direction that has an
eligible request to it, and when both directions have one it serves them in
turn, passing to the other after each column command of the served
direction. While the oldest eligible request of the served direction misses
the open row, column commands are picked for that bank only until HIT_CAP of
them have issued, and the bank is then precharged and opened for that
request even over queued row hits.

The target is that with all four ports saturated at weights 8, 4, 2 and 2
each port's share of data cycles is within 5% of its weight share over every
100,000-cycle window, and that no 64-byte read on a port of nonzero weight
waits more than 600 cycles while another port streams rows. A port is
saturated when it keeps a request waiting for admission at its queue head on
each pseudo-channel that it uses.

A port's R channel carries at most one beat per cycle, which is half of the
channel's peak of two. Where the ports that are backlogged do not all read at
once (a port holds RREADY low, say), a port's weight share among them can
exceed what its own channel carries. The target share of each backlogged port
is then its weight share with every share capped at one half for a port that
only reads, the excess divided among the uncapped ports in proportion to
their weights, repeated until no share exceeds its cap. At weights 8, 4, 2
and 2 with all four ports backlogged no share exceeds one half, so the rule
changes nothing there. At weights 8, 4 and 2 over three reading ports the
target shares are 0.500, 0.333 and 0.167 rather than 0.571, 0.286 and 0.143.

For 64-byte traffic the design target is that four ports, each streaming
reads of whole 4 KB blocks with no row hint through rows of a VBA that no
other port uses, two ports on each pseudo-channel, together receive at least 90% of the data-bus peak of two beats per
cycle (one per pseudo-channel), measured over 20,000 cycles after the first
10,000.

Latency bounds
==============

The bounds below are given in controller cycles, with ROW_AGE written A.
Each term is given as a formula of the timing registers of section `Command
timing`_, in tCK and rounded up to whole cycles, and as its value at the
reset timings and register values. Terms marked as assumed rest on the
design's pipeline registers or on the command arbiter's choice between the
row and column paths, which this specification does not fix. Test benches
check every read and every row request against the values at reset.

Row start
---------

A row request starts within S cycles of the later of its admission and the
first cycle in which it is not parked (its admission for row writes and
maintenance rows). The case covered has refresh at any cap and any column
traffic, and no training round. The row reaches ROW_AGE A cycles after that
cycle. The other row requests of its pseudo-channel, at most seven, can
then hold the aged-row token once each ahead of it: those admitted before
it, and one admitted after it that took the token while it was younger than
ROW_AGE. The row then takes the token itself. Before each of these token
periods the token can stay free while a column head waits for the VBA of
the row next in turn.

.. table:: Row start bound S

   ========================================================== ============== ========
   Term                                                       Cycles         Default
   ========================================================== ============== ========
   Wait until the row has reached ROW_AGE                     A              512
   Token periods of the other rows, at most seven             7 x (H + T)    21,749
   Token period of the row itself                             H + T          3,107
   Total                                                      A + 8 (H + T)  25,368
   ========================================================== ============== ========

H is the longest time for which the token stays free while a column head
waits for the VBA of the row next in turn, and T the longest time from a row
taking the token to the issue of its ACT A.

.. table:: Token held free H

   ========================================================== ============== ========
   Term                                                       Cycles         Default
   ========================================================== ============== ========
   Sequence running on the VBA and one chosen behind it,      2 x 64 + 8     136
   with the choice registers (8, assumed)
   Write recovery and precharge after its last column         (WL + 2 +      22
                                                              tWR + tRP) / 2
   Total                                                                     158
   ========================================================== ============== ========

.. table:: Token period T

   ========================================================== ============== ========
   Term                                                       Cycles         Default
   ========================================================== ============== ========
   Column requests to the VBA pending at the token, 64 reads  48 x tRC / 2   1,152
   and 32 writes, all row misses over two banks
   Row sequences on other VBAs between the column windows of  48 x tRC / 2   1,152
   that work, no more cycles than the column work (assumed)
   Rows that the holder must follow in block order, at most   4 x 93         372
   four WR_row, each with 64 columns, its write recovery and
   precharge as below (22) and its activates, (tRRDS +
   tRCDWR) / 2 (7)
   Row sequence on another VBA holding the column slots       64             64
   Write recovery and precharge after the last column         (WL + 2 +      22
                                                              tWR + tRP) / 2
   Refresh batch of the VBA                                   (tRREFD +      154
                                                              tRFCpb) / 2
   Registered offers of refresh, row generator and arbiter    16             16
   (assumed)
   Choice at LEAD columns before the end of a running         LEAD           17
   sequence
   Total                                                                     2,949
   ========================================================== ============== ========

LEAD is (tRRDS + max(tRCDRD, tRCDWR)) / 2 + 8 cycles, rounded down, the
point at which the row command generator chooses the next sequence.

A row request is chosen by the weighted round or by a promotion long before
this bound in normal operation. The bound counts only the token, because a
lighter port's row can be passed by heavier ports' rows for as long as they
keep coming.

64-byte read
------------

A 64-byte read on a port of nonzero weight waits at most R cycles from
ARVALID to its first R beat while other ports stream row reads. The case
covered has RREADY high on the read's port, no 64-byte traffic and no
WR_row of other requesters, no training round, and at most one refresh
batch and one aged-row token on the VBAs that the read waits for. The read
may have older 64-byte reads of its port queued ahead of it on its
pseudo-channel, and its port may have row reads that have not started. A
queued row that has not been chosen never holds the read, so the read waits
for the sequences chosen or running on its VBA when it reaches the head of
its port's queue, for the aged row, and for the older reads of its port.

The sum for a read that reaches the head of its port's queue with no row
read of its port waiting before it is given below. A read behind a row read
of its port that has not been admitted also waits for that admission, which
the bound does not cover. Class 10 of the admission classes (section
`Quality of service`_) adds at most ROW_KEEP_LIMIT cycles (128) to that
wait while it holds the row read. Each entry that a port ahead takes in
those cycles can then leave the row read waiting for space until a row read
entry frees, which is not bounded here either.

.. table:: 64-byte read bound R at the head of the queue

   ========================================================== ============== ========
   Term                                                       Cycles         Default
   ========================================================== ============== ========
   AR acceptance, skid buffer, map and split to the queue     5              5
   head (assumed)
   Admission behind one head of every other requester         4              4
   Sequence running on the read's VBA and one chosen behind   2 x 64 + 8     136
   it, with the choice registers (assumed)
   Precharge after the last RDA                               (tRTP + tRP)   12
                                                              / 2
   Row holding the aged-row token of the read's VBA           64             64
   Precharge after its last RDA                               (tRTP + tRP)   12
                                                              / 2
   Refresh batch of the VBA                                   (tRREFD +      154
                                                              tRFCpb) / 2
   Registered offers of refresh, row generator and arbiter    16             16
   (assumed)
   Sequence on another VBA holding the column slots           64             64
   Activate to read                                           tRCDRD / 2     8
   Idle cycles at sequence boundaries and window registers    8              8
   (assumed)
   Read latency to release                                    RD_LAT + 1     17
   SECDED, return buffer and R output (assumed)               7              7
   Total                                                                     507
   ========================================================== ============== ========

A read with k older 64-byte reads of its port queued ahead of it on its
pseudo-channel reaches the head of the queue when the read before it is
admitted, which is when the row path releases that read's VBA. The sequence
that was chosen at that point may be on its own VBA, and it also holds the
column slots in which the read before it would issue, so every older read
adds the terms below and no more. The head of the queue stops further rows
on its VBA, so the older reads' waits do not add up.

.. table:: Terms added by each older 64-byte read queued ahead

   ========================================================== ============== ========
   Term                                                       Cycles         Default
   ========================================================== ============== ========
   Sequence on the read's VBA chosen before it reached the    64             64
   head, holding the column slots after the older read
   Idle cycle at that sequence boundary (assumed)             1              1
   Total per older read                                                      65
   ========================================================== ============== ========

The bound for reads queued several deep is therefore R + 65 k, as listed
below with and without the refresh batch in the wait.

.. table:: 64-byte read bound for reads queued several deep

   ================================= ================== ======================
   Read                              With a batch       Without a batch
   ================================= ================== ======================
   First (k = 0)                     507                353
   Second (k = 1)                    572                418
   Third (k = 2)                     637                483
   Fourth (k = 3)                    702                548
   ================================= ================== ======================

The 600-cycle target is met by this sum for the first two reads of a port's
queue in every case of the bound, and for reads queued three and four deep
only when no refresh batch falls in the wait. A forced batch of one of the
VBAs in the wait, at the postponement cap, therefore leaves the third and
fourth reads without a stated bound under 600 cycles.

A 64-byte read behind a row read of its own port that has not started waits
as follows. When the row read has another ID and the port's free slots on
the pseudo-channel cover 64 for each of its row reads that have not started
and one more, the read reserves ahead of the row read and the bound R
applies unchanged. With fewer free slots it waits for its port's own R
channel to free them, which the bound does not cover. When the row read has
the read's own ID, the read promotes it, is admitted once it starts, and
its R beat follows the row read's last beat. The sum for that case is given
below.

.. table:: 64-byte read bound behind a row read of its own ID

   ========================================================== ============== ========
   Term                                                       Cycles         Default
   ========================================================== ============== ========
   AR acceptance, skid buffer, map and split to the queue     5              5
   head (assumed)
   Sequence running and one chosen behind it when the read    2 x 64 + 8     136
   reaches the head, with the choice registers (assumed)
   Row holding the aged-row token, chosen ahead of the        64             64
   promoted row
   Precharge after a last RDA on the promoted row's VBA       (tRTP + tRP)   12
                                                              / 2
   Refresh batch of the promoted row's VBA                    (tRREFD +      154
                                                              tRFCpb) / 2
   Registered offers of refresh, row generator and arbiter    16             16
   (assumed)
   Activates of the promoted row to its first column          (tRRDS +       9
                                                              tRCDRD) / 2
   Column commands of the promoted row                        64             64
   Sequence on another VBA holding the column slots           64             64
   Idle cycles at sequence boundaries and window registers    8              8
   (assumed)
   Read latency to release                                    RD_LAT + 1     17
   SECDED, return buffer and R output (assumed)               7              7
   Total                                                                     556
   ========================================================== ============== ========

The row read's own R beats leave while its later columns are issued, one
beat per cycle, so they are back out by the time the read's data returns.
The target of 600 cycles is met with 44 cycles of margin in this case, and
with 93 cycles for a read at the head of its port's queue.

A row read of the port ahead of the promoted one in the port's request
order on the pseudo-channel is promoted with it and adds its sequence and
one idle cycle (65 cycles) to the sum. A read behind two row reads of its
port that have not started, the younger of its own ID, therefore waits at
most 621 cycles, above the target.

DRAM command interface
======================

Command encoding
----------------

The command kinds are encoded as follows.

.. table:: Command encoding

   ======= ====== =================================================
   Kind    Code   Fields used
   ======= ====== =================================================
   NOP     0      none
   ACT     1      bank, row
   PRE     2      bank
   PREA    3      none (all banks)
   RD      4      bank, col, probe set
   RDA     5      bank, col, probe set, with auto-precharge
   WR      6      bank, col, probe set
   WRA     7      bank, col, probe set, with auto-precharge
   REFPB   8      bank
   MRS     9      bank (mode register), row (opcode)
   ======= ====== =================================================

Each cycle carries at most one column command (RD, RDA, WR, WRA) and at most
one row-class command (ACT, PRE, PREA, REFPB, MRS) per pseudo-channel, in
different phases. A row-class and a column command to the same bank are never
in the same cycle, and PREA or MRS never shares a cycle with a column
command. A phase without a command has valid 0 and kind NOP.

Command timing
--------------

A command is issued in the cycle in which it is on o_phy_cmd_*, and its time
ts is 2c + p in tCK. The device must see every interval below, each measured
from command to command in tCK. RL and WL are the read and write latencies.

.. table:: Intervals

   ================================= ============================================
   Constraint                        Rule
   ================================= ============================================
   ACT to RD, same bank              at least tRCDRD
   ACT to WR, same bank              at least tRCDWR
   ACT to PRE, same bank             at least tRAS
   PRE to ACT, same bank             at least tRP
   ACT to ACT, same bank             at least tRC
   RD to PRE, same bank              at least tRTP
   WR to PRE, same bank              at least WL + 2 + tWR
   REFPB to any command, same bank   at least tRFCpb
   ACT to ACT, same bank group       at least tRRDL
   ACT to ACT, any two banks         at least tRRDS
   Any four ACTs                     a fifth ACT at least tFAW after the first
   Column to column, same group      at least tCCDL
   Column to column, any             at least tCCDS
   RD to WR                          at least tRTW
   WR to RD                          at least WL + 2 + tWTR
   REFPB to REFPB                    at least tRREFD
   Data bus                          a read holds [ts + RL, ts + RL + 2), a write
                                     [ts + WL, ts + WL + 2), and no two overlap
   ================================= ============================================

ACT needs the bank closed, and RD, WR and PRE need it open, so a PRE to a
closed bank is never issued. REFPB needs the bank idle: closed, tRP after its
last precharge, tRC after its last ACT and tRFCpb after its last REFPB. MRS
needs every bank idle in the same sense. RDA and WRA close the bank at once
for RD, WR and PRE, with an implied precharge at the earliest time at which a
PRE to the bank would be legal after them (ts + tRTP for RDA, ts + WL + 2 +
tWR for WRA, and never before ACT + tRAS or the write recovery of an earlier
WR), and the next ACT to the bank needs that time plus tRP. PREA needs the
precharge conditions of every open bank, and of every bank whose implied
precharge after RDA or WRA is still to come. tR2RS and tW2WS space row sequences
on one VBA and belong to the row command generator.

The reset values of the timing registers are the reference documents'
figures rounded up to whole tCK (tREFIpb rounded down), with HBM-class values
for the intervals that the documents do not give.

.. table:: Timing defaults

   ========== ========= ============== ===========================
   Register   Default   Figure         Source
   ========== ========= ============== ===========================
   T_RRDS     3         2 ns           reference documents
   T_RRDL     4         3.75 ns        HBM-class
   T_CCDS     2         1 ns           reference documents
   T_CCDL     4         3.75 ns        HBM-class
   T_RC       48        45 ns          reference documents
   T_RCDRD    15        14 ns          HBM-class
   T_RCDWR    11        10 ns          HBM-class
   T_RAS      33        31 ns          HBM-class
   T_RP       15        14 ns          HBM-class
   T_RTP      8         7.5 ns         HBM-class
   T_WR       16        15 ns          HBM-class
   T_RFCPB    299       280 ns         reference documents
   T_RREFD    9         8 ns           reference documents
   T_FAW      16        15 ns          HBM-class
   T_RTW      8         7 ns           reference documents
   T_WTR      8         7.5 ns         HBM-class
   T_R2RS     69        64 ns          reference documents
   T_W2WS     69        64 ns          reference documents
   T_REFIPB   4157      3.9 us         reference documents
   RL         14        13 ns          HBM-class
   WL         10        9.4 ns         HBM-class
   RD_LAT     16        cycles         covers RL 14 and gate 7
   ========== ========= ============== ===========================

A timing register may be written at any time. A new value applies to
intervals that start after the write. Software is expected to change timings
only while no traffic runs. WL must be between 6 and 32, and RD_LAT at most 63.

Refresh
-------

Each pseudo-channel refreshes its banks with REFPB in batches. A batch is
two REFPB to the two banks of one VBA, bank A first and bank B at least
tRREFD later, so that their tRFCpb overlap. Batches go to the VBAs in the
fixed order 0, 1, ..., 7, 0, and a VBA never has more than one batch in
progress. One batch becomes owed every 2 x tREFIpb tCK (T_REFIPB controller
cycles). The interval timer runs while refresh is enabled after the sweep
that follows reset. Its first tick is T_REFIPB cycles after the cycle of the
last REFPB of the sweep, or T_REFIPB - 1 cycles after the first cycle in
which the engine sees refresh_en set again, and the batch is owed from the
cycle after the tick. The engine registers refresh_en, so it sees a new value
one cycle after CTRL.refresh_en takes it. The engine keeps a count of owed batches, and the
oldest owed batch is always the next VBA in order.

An owed batch starts (its REFPB to bank A is offered) once its VBA is idle:
no row request is queued or running on the VBA, no column request is queued
for either of its banks, and both banks are closed. While a batch is owed
the column scheduler closes the two banks of its VBA as soon as no queued
request hits them, and other VBAs keep working. From the cycle after a batch
starts to be offered until its second REFPB is issued, its VBA is closed to
admission on both paths, the row command generator starts no sequence on it
and the column scheduler issues no ACT, RD or WR to its banks. Requests
admitted to the VBA in the cycles before it closed wait until the batch has
been issued. A REFPB that is not forced is the lowest-priority row-class
command, below row-path activates and column-path ACT and PRE. The second
REFPB of every batch is offered as forced, so that the two tRFCpb overlap.
On a pseudo-channel with no request queued, an owed batch whose two banks are
idle (section `Command timing`_) has its first REFPB issued within 16 cycles
of the tick.

A batch that waits is postponed. At each interval tick that finds an owed
batch not yet started, one postponement is counted in REF_POSTPONED. When
the number of owed batches exceeds the postponement cap (REF_CTRL.cap,
values above 7 act as 7) the batch at the head is forced:

* its VBA closes to admission for both paths, and the row command generator
  starts no new sequence on it, while a sequence whose first ACT has been
  issued completes,
* the column scheduler issues no ACT, RD or WR to the two banks and
  precharges them whatever hits are queued, and the queued requests
  re-activate after the batch,
* its REFPB are offered as forced, ahead of every other row-class command,
* REF_FORCED counts it once when its first REFPB is issued.

A forced batch has both REFPB issued within B cycles of the first cycle in
which it is forced, where

   B = 128 + ceil((tRRDS + max(tRCDRD, tRCDWR) + WL + 2 + tWR + tRP + tRREFD) / 2) + 16

with the timing values in tCK. The term 128 covers the 64 column slots of a
row sequence running on another VBA and the 64 of a sequence on the forced
VBA whose activates were issued behind it. The term in brackets covers that
sequence's activate-to-column delay, the write recovery and precharge of its
last column and the spacing of the two REFPB. The 16 cycles cover the
registered offers of the refresh engine, the schedulers and the command
arbiter. A column-path bank is precharged well within the same bound. At the
default timings B is 179 cycles. The owed count therefore never rises above
cap + 1 while T_REFIPB is larger than B, and no batch is postponed more than
cap intervals.

Consecutive REFPB to one bank are therefore at most (8 + cap) x T_REFIPB + B
controller cycles apart, which is within the device deadline of
32 x tREFIpb tCK at every cap up to 7 at the default timings. Lowering the cap
below the number of batches already owed forces the owed batches one after
another, and the count is again at most cap + 1 once they have been issued.

A VBA is refreshing from the cycle after the issue of its first REFPB until
the last cycle before the one whose phase 0 is at least tRFCpb after its
second REFPB, and neither path issues a command to its banks in that time
except a PRE to bank B between the two REFPB of a forced batch, which starts
whatever its banks hold. The
drift tracker treats any refreshing VBA as a refresh shadow. A row request
to a VBA with a batch owed but not forced is admitted and runs first, and
the batch follows it. When the batch is forced before the row's first
activate, the row waits in its queue for both REFPB and then runs. A
WR_row to a VBA whose batch is forced waits at admission until both REFPB
have been issued, and then runs. In both cases
the data written is the WR_row data.

While CTRL.refresh_en is 0, no batch becomes owed, the owed count is
cleared, and no batch starts. A batch that has started to be offered
completes. When refresh_en is set again, the next batch is for the VBA next
in order. Software that clears refresh_en is responsible for the device
deadline.

After a core reset the refresh schedule is lost, because the DRAM was not
reset. Once the recovery PREA has been issued, each pseudo-channel refreshes
every VBA once, in order 0 to 7, with forced batches. These 16 REFPB per
pseudo-channel follow the PREA before any other command, whatever the value
of refresh_en, and STATUS.ready is set and admission starts only after the
last of them on both pseudo-channels. The interval timer then starts with
no batch owed, and the next batch is for VBA 0. A REFPB issued just before
the reset is covered by the 320-cycle quiet window of the recovery.

The device model must therefore see, on each pseudo-channel: REFPB in pairs
to banks A and B of one VBA with no other REFPB between them, the pairs in
VBA order, every interval of section `Command timing`_ (tRFCpb, tRREFD and
the bank idle conditions), every bank refreshed within 32 x tREFIpb tCK of
its last REFPB or of the end of the sweep, and, after a core reset, PREA
followed by the 16 REFPB of the sweep before any ACT, RD, WR or MRS.

Write data
----------

For a WR or WRA issued in cycle c and phase p, the write burst is on
o_phy_wdata in cycle c + floor((p + WL) / 2) with o_phy_wdata_phase equal to
(p + WL) mod 2, so it starts at tCK time ts + WL. Word w occupies bits
[72w + 71 : 72w] of o_phy_wdata, with data in the low 64 bits and the check
byte in the high 8. o_phy_wmask[w] = 1 means that word w, with its check
byte, is not written.

Read data
---------

DQ bit d (0 to 71) of beat w of a read burst is bit 72w + d of i_phy_rdata.
Lane l (0 to 8) is DQ 8l to 8l + 7, and lane 8 carries the check bytes. For a
RD or RDA issued in cycle c and phase p, the PHY presents lane l with
i_phy_rdata_valid[l] = 1 in cycle c + floor((p + RL) / 2) + 2 + g(l), where
g(l) is the lane's gate offset and 2 is the PHY's read pipeline. The data on
a lane is correct only when g(l) equals the lane's true arrival skew. The
DRAM returns reads in issue order.

The controller releases a burst in the cycle in which the last of its nine
lanes arrives, and not before c + RD_LAT. RD_LAT must be at least
floor((1 + RL) / 2) + 2 plus the largest gate offset. A lane still missing
at c + RD_LAT + 8 is a gate error. The burst is then released in that cycle
and returned as uncorrectable in every word with its missing lanes read as
zero, STATUS.gate_error and IRQ_STATUS.gate_error are set, and the late data
is discarded. A gate error is not an ECC event and is not
logged or counted as one. Its R beats are SLVERR whether ECC is enabled or
not. With ECC disabled, a gate error on the read of a
read-modify-write merges zero bytes for the missing lanes, and only the gate
error status shows it.

A lone 64-byte read on an idle controller, to a closed bank and with no
refresh batch of its VBA under way, has its R beat 43 cycles after its AR
handshake at the reset timings and register values, with RREADY high. The
terms are given below, rounded up to whole cycles.

.. table:: Lone 64-byte read to a closed bank

   ========================================================== ============== ========
   Term                                                       Cycles         Default
   ========================================================== ============== ========
   AR acceptance, skid buffer, map and split to the queue     5              5
   head (assumed)
   Admission, column scheduler selection and command          6              6
   arbiter, to the ACT (assumed)
   Activate to read                                           tRCDRD / 2     8
   Read latency to release                                    RD_LAT + 1     17
   SECDED, return buffer and R output (assumed)               7              7
   Total                                                                     43
   ========================================================== ============== ========

PHY control
-----------

The PHY holds per-lane read gate offsets, a read Vref code and, for each
DQ bit and direction, a main tap and four probe taps (0 to 63), one in each
of the probe-tap sets 1 to 4. A read or write command whose probe field is
s (1 to 4) is sampled or launched with probe-tap set s of its direction, and
one whose probe field is 0 with the main taps. Probe field values 5 to 7 are
never sent.

RD_MAIN and WR_MAIN write a shadow register of the main tap, not the main tap
itself. COMMIT (index and value 0) copies every read and write shadow of its
pseudo-channel into the main taps at once. A COMMIT presented in cycle k
takes effect between data cycle k - 1 and data cycle k, where data cycle k is
the tCK interval [2k, 2k + 2) of that pseudo-channel's data bus. The
controller presents a COMMIT only when no burst's data window (section
`Command timing`_, row Data bus) on that pseudo-channel overlaps data cycle
k, so every burst sees either the old or the new main taps in all its beats.
The other selects take effect for bursts whose command is issued after the
cycle in which the update is presented.

At reset the PHY's gate offsets are 0, its main, shadow and probe taps 32 and
its Vref code 32. Who drives the port is given in section `PHY control
ownership`_.

Read-pattern mode
-----------------

MRS to mode register 15 controls the device's read-pattern mode. Opcode
bit 0 enables the mode and bits 13:1 are a seed S. In read-pattern mode every
RD returns, on lane l at beat w, the low byte of the lane's LFSR state after
8w steps. The state at the start of each read is {S[12:0], 3'b001} XOR
{l[3:0], 12'h000}, and one step is s = {s[14:0], s[15] ^ s[13] ^ s[12] ^
s[10]} (polynomial x^16 + x^14 + x^13 + x^11 + 1). Writes are unaffected.
Other mode registers are accepted and ignored.

Training and drift tracking
===========================

The training engine sets the PHY's read gate offsets, read and write taps and
read Vref from measurements made through the normal data path, and the drift
tracker keeps the taps centred afterwards. Both send their accesses to the
maintenance region as maintenance requests (requester 4 of each
pseudo-channel's arbiter), with the same admission, ordering and exclusion
rules as client requests. Maintenance reads bypass SECDED and return
raw to the engines, so they never reach an AXI port, the error log or the
ECC counters.

Maintenance region use
----------------------

Every maintenance access is a 64-byte column access to row 16383 of VBA 7
of its pseudo-channel, in bank 11 (bank A, member m = 0) or bank 15 (bank B,
m = 1), which is the byte address 0x3FFF_E000 + 0x1000 x pc + 0x80 x col +
0x40 x m. The two banks are in different bank groups, so accesses that
alternate between them are spaced by tCCDS. The columns are used as listed
below.

.. table:: Maintenance region columns

   ========= ======== ====================================================
   Column    Bank     Use
   ========= ======== ====================================================
   0         A and B  Pattern P, written at the end of training, read by
                      drift read probes
   1 to 4    A        Reads in read-pattern mode (contents not used)
   8 to 15   A        Write deskew, sweep step t uses column 8 + (t mod 8)
   16 to 19  A or B   Drift write probes with probe-tap sets 1 to 4, bank
                      A for sets 1 and 3 and bank B for sets 2 and 4
   ========= ======== ====================================================

The reads and writes of the engines follow every interval of section
`Command timing`_. MRS is issued only when every bank of its
pseudo-channel is idle, so open banks are precharged first.

Patterns
--------

The pattern is the read-pattern mode data of section `Read-pattern mode`_
with the training seed S = 0x0B5A (MRS opcode 0x16B5 to enable the mode,
0x0000 to leave it). In read-pattern mode the expected byte of lane l (0 to
8) at beat w is that LFSR byte. The write pattern P has, in word w, data byte
l (0 to 7) equal to the expected read-pattern byte of lane l at beat w. Its
check byte is written by the controller from the data like any other write,
so the expected read-back of P in normal mode has the SECDED check byte of
word w on lane 8.

A DQ bit d of a returned burst passes when it equals the expected bit in all
eight beats. A DQ bit is inverted when it equals the complement of the
expected bit in all eight beats.

PHY behaviour assumed by training
---------------------------------

Training and drift tracking rely on the following behaviour of the PHY, which
the testbench PHY model implements.

* Read bit d sampled with tap t at Vref code v is correct in every beat of a
  burst when t lies in its read eye at v, and inverted in every beat
  otherwise. The read eye is a window of consecutive taps, symmetric about
  the bit's true read centre, whose half-width shrinks as v moves from the
  bit's best Vref code.
* Write bit d launched with tap t is stored correctly when t lies in its
  write eye, and inverted otherwise. The write eye is a window of
  consecutive taps symmetric about the bit's true write centre and does not
  depend on Vref.
* A lane whose gate offset differs from its true arrival skew returns its
  bytes with beats 1, 3, 5 and 7 complemented, on top of the eye behaviour.
  Gate offsets, arrival skews and the read data timing are those of section
  `Read data`_.
* A burst is sampled or launched with the probe taps, gate offsets and
  Vref in effect at its command, and with the main taps in effect during
  its data window. Main taps change only at a COMMIT, as described in
  section `PHY control`_.

The engines change neither a probe tap nor the Vref nor a gate offset that
a burst in flight on that pseudo-channel uses, so the first part of the last
rule never decides an outcome. Training changes them only while none of its
own bursts is in flight, and the drift tracker writes a probe-tap set only
while no access of its pseudo-channel that uses the set is outstanding. A
main-tap change reaches the PHY only through a COMMIT, whose data cycle holds
no burst of its pseudo-channel, so no burst is sampled or launched with main
taps that change under it.

Training
--------

A write of 1 to CTRL.train_start starts training when training is not
running and STATUS.ready is set. It is ignored while training runs, and
waits while STATUS.ready is clear. While training runs, STATUS.train_busy is
set and client requests are not admitted on either pseudo-channel. Client
requests already admitted complete normally, and AXI ports keep accepting
bursts up to their queue limits. Training then drains the work that has
started on each pseudo-channel, which is every admitted column request and
every chosen row sequence, until none is pending and no burst is in flight.
Row requests that were admitted and have not started stay queued, are not
chosen while training runs, hold no bank and hold no aged-row token, so a
port that stalls its R channel never holds training. Training then trains PC0 and
then PC1 in the steps below. All taps and offsets are swept over their whole
range in increasing order. Training uses probe-tap set 1 only.

.. table:: Training steps, per pseudo-channel

   ====== ========================== ===========================================
   Step   Name                       Accesses
   ====== ========================== ===========================================
   1      Read gate                  MRS enable. For each gate offset g = 0 to
                                     7: write g to all nine lanes, then two
                                     reads (columns 1, 2) with main taps.
                                     Then the nine chosen offsets are
                                     written.
   2      Read deskew                For each tap t = 0 to 63: write t to the
                                     72 read probe taps, then two probe reads
                                     (columns 1, 2). Then the 72 read main
                                     taps are written with the centres and
                                     committed.
   3      Write deskew               MRS disable. For each tap t = 0 to 63:
                                     write t to the 72 write probe taps, one
                                     probe write of P to column 8 + (t mod 8),
                                     then one read of that column with main
                                     taps.
   4      Read Vref sweep            MRS enable. For each Vref code v = 16,
                                     20, ... 44: write v to VREF, then the
                                     sweep of step 2 on the probe taps.
   5      Finish                     Write the chosen Vref, the 72 read main
                                     taps and the 72 write main taps, and
                                     commit them. MRS disable. Write P to
                                     column 0 of bank A and then of bank B
                                     with main taps.
   ====== ========================== ===========================================

All PHY control updates of a sweep point are made before its first access,
and the next point starts only after every access of the current point has
returned. The two reads of a point are in flight together, and the write and
read of a step 3 point are admitted back to back and ordered by the
read-after-write rule of section `Ordering`_.

The outcome of a point is decided per lane or bit as follows.

* Step 1: lane l passes gate g when each of its eight DQ bits passes or is
  inverted in both reads. The lane's gate offset is the lowest passing g.
* Steps 2 to 4: bit d passes tap t when it passes in every access of the
  point. The bit's window is its longest run of consecutive passing taps,
  the lowest one on a tie, from lo to hi. Its centre is (lo + hi) / 2
  rounded down, and its eye width is hi - lo + 1.
* Step 4: the worst-bit width of a Vref code is the smallest read eye width
  over the 72 bits. The chosen Vref is the code with the largest worst-bit
  width, the lowest code on a tie, and the read taps are the centres found
  at that code.

Step 2 sets the read main taps used by the read-backs of step 3. Its widths
are replaced by those of step 4.

When every lane and bit of both pseudo-channels has a window, training sets
STATUS.init_done, clears train_busy, and client admission resumes. When a
lane in step 1, a bit in step 2 or 3, or a bit at every Vref code of step 4
has no passing tap, training stops at the end of that step. It disables
read-pattern mode by MRS and leaves the PHY settings as they are. It then
sets STATUS.train_error and IRQ_STATUS.train_error, records the location in
TRAIN_INFO, leaves init_done clear and clears train_busy, and client
admission resumes. The location is the lowest lane or bit that failed
in that step (for step 4, at the last Vref code). A new train_start clears
init_done, train_error and TRAIN_INFO and trains again.

With no client traffic waiting and the reset timings, training takes at most
160,000 cycles (300 us) from the train_start write to init_done. Each sweep
point costs up to 72 PHY control updates plus one maintenance round trip, and
the 10 sweeps of 64 points per pseudo-channel dominate. Admissions of client
requests that were queued when training started add their drain time.
Training assumes eyes that hold still while it runs. The tracking figures of
section `Drift tracking`_ apply from the end of training.

A core reset abandons training. init_done, train_busy, train_error,
TRAIN_INFO and the result window return to their reset values, and the PHY
keeps whatever settings training had written. Software starts training again
after the reset. The maintenance region contents are lost.

Training results
----------------

The results are read over APB in the window TRAIN_RESULT[k] (0x400 + 4k,
k = 0 to 255), with the pseudo-channel in k[7]. Entries not listed read 0.
The window shows the values as they stand, so it changes during training and
its tap and eye width fields follow the windows of the drift tracker.

.. table:: TRAIN_RESULT entries, pseudo-channel pc = k[7]

   ================== =================================================
   k[6:0]             Fields (reset value)
   ================== =================================================
   0                  [3l+2:3l] gate offset of lane l, l = 0 to 8 (0)
   1                  [5:0] chosen Vref code (32), [14:8] worst-bit read
                      eye width, [22:16] worst-bit write eye width (0)
   8 + d, d = 0..71   [5:0] read main tap (32), [13:8] write main tap
                      (32), [22:16] read eye width (0), [30:24] write eye
                      width (0)
   ================== =================================================

TRAIN_INFO (0x018, RO) holds the training status as follows.

.. table:: TRAIN_INFO fields

   ======== ================================================================
   Bits     Field (reset value 0)
   ======== ================================================================
   [2:0]    failing step, 1 to 4 (0 when no error)
   [3]      pseudo-channel of the failure
   [10:4]   lane (step 1) or DQ bit (steps 2 to 4) of the failure
   [16]     error, set with STATUS.train_error
   [17]     a PHY_CTL write was dropped (sticky until train_start)
   [18]     done, training finished with or without error
   ======== ================================================================

PHY control ownership
---------------------

The PHY control port is driven by training while train_busy is set, by the
drift tracker while it is enabled (init_done set and DRIFT_PERIOD not 0),
and by the PHY_CTL register otherwise. A PHY_CTL write made while an engine
owns the port completes on APB with OKAY and no effect, and sets
TRAIN_INFO[17]. A PHY_CTL write made while no engine owns the port is
presented on the port two cycles after the register write, because the port
is registered after the choice of its owner. The drift tracker keeps the
port after it is disabled until its commit, if any, has been presented.

Drift tracking
--------------

The drift tracker runs while init_done is set, DRIFT_PERIOD is not 0 and
training does not run. Each pseudo-channel becomes due for a round every
DRIFT_PERIOD cycles, and PC1 is due half a period after PC0. PC0 is first
due in the cycle in which the tracker is enabled. The rounds of the two
pseudo-channels run independently, so an access that waits on one
pseudo-channel does not delay the other. A round starts when its
pseudo-channel is due and no round of it is running. A due that falls while
a round runs starts the next round as soon as that round ends, and is never
lost. A round covers all nine lanes of its pseudo-channel and probes every
read and write eye at both edges.

Each bit keeps its main tap m and a window lo to hi around it, separately
for reads and writes. Training sets m to the centre of the bit's window and
lo and hi to its last passing taps, and the tracker moves all three. The
inner probe of an edge sits on its last passing tap and the outer probe one
tap beyond it, clamped to 0 and 63, each in its own probe-tap set.

.. table:: Probe-tap sets of a drift round, for reads and for writes alike

   ===== ============ ====== ============================================
   Set   Probe tap    Bank   Burst
   ===== ============ ====== ============================================
   1     lo           A      read of column 0, or write of P to column 16
   2     hi           B      read of column 0, or write of P to column 17
   3     lo - 1       A      read of column 0, or write of P to column 18
   4     hi + 1       B      read of column 0, or write of P to column 19
   ===== ============ ====== ============================================

Round sequence
~~~~~~~~~~~~~~

A round runs in four steps.

1. Probe taps. The 576 probe taps of the round (four sets, two directions,
   72 bits) are written, at most one per cycle, before the first access.
2. Accesses. The round makes twelve accesses in two groups: four probe
   reads of column 0 with sets 1 to 4, and four probe writes of P to
   columns 16 to 19 with sets 1 to 4 followed by four reads of those
   columns with the main taps (the read-backs). Every access goes to the
   bank of its set in the table above, so the accesses of a group alternate
   between bank A and bank B. The first group to issue is the direction of
   the last column command issued on the pseudo-channel (reads when there
   was none). Each access is requested in the cycle after the one before it
   is admitted, without waiting for read data, in the order below. The
   pattern P of the probe writes is placed in the write buffer ahead of
   them, so a group of writes is requested in consecutive cycles like a
   group of reads. A group is admitted within the maintenance requester's
   reservation of each column queue (QOS_RESERVE[4], four reads and four
   writes at reset), so the four accesses of the first group of a queue do
   not wait for client entries to retire when client requests fill the rest
   of that queue. In the order after a write, the read-backs take the four
   reserved read entries until their probe writes issue, so the probe reads
   that follow can wait for client entries to retire.

   * After a write: the probe writes, the read-backs, the probe reads.
   * After a read or none: the probe writes, the probe reads, the
     read-backs. The first read-back is requested only once the results of
     the four probe reads are in.

   Among client reads, the column path issues a write when a read-back
   depends on it. The probe reads open the maintenance row in both banks,
   and a write group issued on that open row goes out in one run. A client
   miss can close the row before the read-backs are requested, and the
   write group then opens it again. When no client read can issue as the
   round's writes are queued, the column path can also turn to the writes
   first. A write group that opens the row itself leaves one idle data
   cycle inside the group, because the write to the bank activated second
   waits for its tRCDWR.
   The read-back of a column follows its probe write by the
   read-after-write rule of section `Ordering`_.
3. Results. Every maintenance read returns with its access number, so each
   result is matched to the access that produced it whatever order the
   column scheduler issued the reads in. A read probe passes on bit d when
   the returned bit equals the pattern in all eight beats, and a write
   probe passes when its read-back does.
4. Updates and commit. Once all eight read results are in, each window
   edge moves by one tap at most and the main tap moves by one tap at most,
   by the rules below. The tracker writes each moved main tap to its shadow
   register (RD_MAIN or WR_MAIN), then commits them (COMMIT) in a data
   cycle that it keeps idle on the pseudo-channel.

A bit's edges move as follows. lo moves up when the bit fails at lo, and
down when it passes at lo and at lo - 1 (not below 0). hi moves down when
the bit fails at hi, and up when it passes at hi and at hi + 1 (not above
63). A window that would close keeps its old edges. The main tap then moves
one tap towards floor((lo + hi) / 2), the centre of the new window, and
stays when it is there. Read and write taps move separately. Tracking the
two edges, rather than the centre alone, keeps the main tap within one tap
of the true centre plus the drift since the round's probes, whatever the
eye width.

The two pseudo-channels share the PHY control port and one lookup of the
stored taps, and take turns, one update per cycle, when both have one to
make. The probe taps are written in the order of the sets, read bits before
write bits, and the updates of step 4 in increasing order of read bits and
then write bits. A round whose probes move no main tap writes no shadow and
makes no commit.

Commit cycle
~~~~~~~~~~~~

After its last shadow write, the tracker chooses data cycle k, the cycle 65
cycles after the one in which that write is presented, or later while the
commit of the other pseudo-channel is pending. From the choice on, the
command arbiter of the pseudo-channel issues no RD, RDA, WR or WRA whose data
window overlaps data cycle k. The
column command that would have used it waits one cycle, so one data cycle of
column issue is held in each direction. The tracker presents COMMIT for its
pseudo-channel in cycle k. Every command that could put data in data cycle k
is issued after the choice, because the lead exceeds the largest read and
write latency that RD_LAT allows, so no burst is on the byte lanes when the
main taps change. An update therefore lands in the round that measured it,
and the client traffic of the other pseudo-channel is not held.

Each moved main tap counts once in DRIFT_UPDATES when its shadow is written,
and every probe read, probe write and read-back counts once in DRIFT_PROBES.

Bandwidth budget
~~~~~~~~~~~~~~~~

A round takes the data cycles of its twelve bursts, the bus turnarounds that
its grouping forces and its commit cycle. Because its accesses are grouped
and the first group runs in the bus direction, a round forces at most one
read-to-write and one write-to-read turn among client bursts of either
direction. The turnaround charge of a round is

   T = ceil((max(0, tRTW + WL - RL - 2) + tWTR + RL) / 2) + 2

data cycles. The first term is the data-bus gaps of the two turns at the
programmed timings (1 and 11 cycles at the reset values). The second term
is one cycle for each turn, because the column path issues the first
command after a turn one cycle after its interval allows it, so T = 14 at
the reset values. The accesses of a group alternate between the banks of
VBA 7, so a group of four takes four data cycles in a row. A round is
charged 12 + T + 1 data cycles when its first access is requested, 27 at
the reset timings. The charge does not count the precharges and activates
that a round causes when client traffic holds the banks of VBA 7 on another
row. The client row is then precharged and the maintenance row activated in
each bank, and after the round the client row is opened again. The two
banks are out of client service for about 20 cycles at each change, which
costs data cycles whenever the other banks have no column work ready.
DRIFT_BUDGET is the charge that one pseudo-channel may take per
DRIFT_PERIOD. A round starts its accesses only when the credit of the
current period covers its whole charge, or when its pseudo-channel's refresh
engine signals a refresh shadow, in which case it is charged nothing. The
credit is set to DRIFT_BUDGET each time the pseudo-channel becomes due. A
DRIFT_BUDGET below the charge of a round lets rounds run only in refresh
shadows.

The reset DRIFT_PERIOD of 2800 cycles (5.25 us) meets the tracking figure
of the requirement, and its bandwidth figure for a round that costs its
charge.

* Bandwidth. 27 data cycles per 2800 is 0.96% of each pseudo-channel's data
  cycles, against 1%. The 1% would allow a period down to 2700 cycles. With
  client column streams on VBA 7 and on one other VBA of the pseudo-channel,
  a round takes 30.6 to 39.0 data cycles (``make sim-top TESTS=train``,
  train_drift_vba7_stream seeds 432 to 434, and 36.5 in
  train_budget_column_random seed 419), which would need a period of
  3900 cycles to stay within 1%. That is above the 3198 cycles of the
  tracking figure, so in that case the bandwidth figure is not met at the
  reset period.
* Tracking. At one tap per 10 us, every bit stays within two taps when each
  edge is probed at least every 6 us (3198 cycles), which keeps the lag of
  an edge under 0.6 taps. The probes of an edge in consecutive rounds are
  one period apart plus the change in their delay from the round's due
  cycle, which the tap writes, the admission of the accesses and refresh
  make vary. 2800 cycles leave 398 cycles for that change.

The reset DRIFT_BUDGET of 32 covers one round at the reset timings, so a
round never waits for credit.

Stopping and resets
~~~~~~~~~~~~~~~~~~~

Writing DRIFT_PERIOD = 0 or starting training stops the tracker. A round that
has not written a shadow is abandoned: from the cycle after the register
write (or the train_start write) no probe tap is written and no new access
is requested. An access that was already requested is completed, because a
maintenance request is held until it is admitted, and the tracker stays busy
until its read data has returned. A round that has written a shadow finishes
its shadow writes and its commit first, so no commit ever takes a half
written set of shadows, and then stops. Training waits for the tracker to be
idle. With no other request pending on its pseudo-channel and the reset
timings, the last PHY control update and the last burst of the tracker
are within 512 cycles of the register write. A test that checks for an idle
PHY therefore writes DRIFT_PERIOD = 0, drains its own traffic and then waits
512 cycles.

A core reset abandons the round at once and drops its results, including
read data still to return. The PHY's shadows may then hold taps that were
never committed. Training after the reset writes every shadow before it
commits, so they are never committed.

Before the first training, after a core reset and after a failed training,
the drift tracker is idle and the PHY_CTL register owns the port.

Data integrity
==============

SECDED code
-----------

Every 64-bit word is stored with eight check bits of a (72,64) Hsiao code.
Data bit i (0 to 55) has as its column the i-th 8-bit value of Hamming weight
3 in increasing numeric order, and data bits 56 to 63 have the first eight
8-bit values of weight 5 in increasing numeric order. Check bit j has column
2^j. Check bit j is the XOR of the data bits whose column has bit j set.

On a read the syndrome is the stored check byte XOR the check byte computed
from the read data. A zero syndrome is good. A syndrome equal to a column is
a single-bit error in that data or check bit, which is corrected. Any other
syndrome is uncorrectable. The DRAM powers up as all zeros, which is a valid
codeword.

When CTRL.ecc_en is 0, check bytes are still written, but reads are returned
as read, with no correction, logging or SLVERR.

Partial writes
--------------

A write piece with a partially strobed 64-bit word is executed as
read-modify-write, whether ECC is enabled or not, because the PHY masks whole
words only. The block is read (and corrected while ECC is enabled), the new
bytes are merged under the strobes, and the merged words are written with
fresh check bytes. If ECC is enabled and the read found an uncorrectable
error in a word that is merged, that word is written with poisoned check
bits: the correct check byte of the merged word with bits 0 and 1 inverted.
Every later read of it therefore sees a double-error syndrome and returns
SLVERR. The uncorrectable read is logged and raises the interrupt like any
other. Fully strobed words are written without a read, and fully unstrobed
words are masked.

Error log
---------

The error log holds the first failing word since it was last cleared, taking
the words of one burst in increasing word order. It records the byte address
of the word (the 64-byte block address plus 8 times the word), its syndrome
and whether it was uncorrectable. Two saturating counters count
corrected and uncorrectable words. A corrected word sets
IRQ_STATUS.ecc_corrected and an uncorrectable word sets
IRQ_STATUS.ecc_uncorrected. Errors found by the reads of read-modify-write are
logged and counted in the same way.

Resets
======

Core reset alone
----------------

While i_rst_n is low, no AXI port accepts a transfer. AWREADY, WREADY,
ARREADY, BVALID and RVALID are low from the first cycle of the reset. Every
request in flight is dropped without a response, the configuration returns
to its reset values, and STATUS.ready clears.

The DRAM is not reset. From the cycle after i_rst_n rises, the ports accept
transfers again. No command reaches the PHY for 320 cycles, which covers a
refresh started just before the reset (tRFCpb up to 480 ns) as well as tRAS,
tRC, write recovery and the largest read latency, and read data arriving from
the PHY in that time is discarded. PREA is then issued to both
pseudo-channels before any other command, every VBA is refreshed once as
section `Refresh`_ describes, and STATUS.ready is then set and admission
starts. DRAM contents survive the reset, except the maintenance region and
every 64-byte block with a write that had not reached the DRAM when the reset
began. Such a block is undefined. It may hold its old or new contents, or,
when the reset fell between a WR command and its write data, whatever the PHY
drove, which can read back as an ECC error or as wrong data. B is sent at
admission, before the write reaches the DRAM, so
this can include writes whose B has been sent. Queued writes drain as soon as
no read can issue, so once traffic has stopped for a few hundred cycles every
write with a B has reached the DRAM and survives a core reset.

APB transfers that start while the core is in reset complete with PSLVERR and
no effect, with PRDATA 0, once the reset has been seen in the APB domain. The
same holds for a few cycles after the reset ends, until the bridge has seen
the core running again. A transfer in flight when a core reset begins
completes after the reset has ended. It completes with PSLVERR and no effect,
or, if the core had already carried it out, with OKAY and its effect then
undone by the reset, or, if it reached the core only after the reset, with
OKAY and its effect kept. PREADY stays low while the transfer waits for the
reset to end. A transfer counts as in flight until the core domain has
withdrawn its acknowledge. One whose acknowledge was withdrawn before the
reset began has been carried out and can still complete, with OKAY and the
response of the access, within four i_pclk cycles of the start of the reset,
because the APB domain sees the acknowledge fall only that much later.

APB reset alone
---------------

While i_prst_n is low, PREADY is low. The APB transfer in flight is
abandoned. A write abandoned this way may or may not take effect, and no
other transfer is affected. Configuration and traffic are not affected. The
first transfer after the reset completes normally, with PREADY low for a few
cycles of each clock while the bridge resynchronizes.

Register map
============

Registers are 32 bits wide. Reserved bits read 0, addresses not listed read
0, and writes to them are ignored without PSLVERR. Counters saturate at
2^32 - 1. A write takes effect in the core before its PREADY. A burst whose
AR or AW handshake falls during a PARTITION write is judged whole by either
the old or the new value.

.. table:: Registers

   ============== =================== ====== ======================================
   Address        Name                Access Fields (reset value)
   ============== =================== ====== ======================================
   0x000          ID                  RO     0x434F_0100
   0x004          CTRL                RW     [0] ecc_en (1), [1] refresh_en (1),
                                             [8] train_start (write 1, reads 0)
   0x008          STATUS              RO     [0] init_done, [1] ready,
                                             [2] train_busy, [3] train_error,
                                             [4] gate_error, cleared only by a
                                             core reset. IRQ_STATUS.gate_error
                                             is the copy that software clears
   0x00C          IRQ_STATUS          W1C    [0] ecc_corrected, [1] ecc_uncorrected,
                                             [2] train_error, [3] gate_error
   0x010          IRQ_ENABLE          RW     [3:0] (0)
   0x014          PHY_CTL             WO     [2:0] sel, [3] pc, [10:4] index,
                                             [23:16] value, reads 0
   0x018          TRAIN_INFO          RO     training error location and status
   0x040 + 4k     timing, k = 0..21   RW     value, see the timing table
   0x100 + 4r     QOS_WEIGHT[r]       RW     [7:0] weight (1), r = 0..4
   0x114          QOS_QUANTUM         RW     [7:0] (64)
   0x118          QOS_DEFICIT_CAP     RW     [15:0] (1024)
   0x11C          QOS_AGE_CAP         RW     [11:0] cycles (1024), 0 disables
   0x120 + 4r     QOS_RESERVE[r]      RW     [5:0] read entries, [12:8] write
                                             entries (8 and 4 for ports, 4 and 4
                                             for maintenance)
   0x140 + 4p     PARTITION[p]        RW     [1:0] pc_mask (3), [11:8] bank_lo (0),
                                             [15:12] bank_hi (15), p = 0..3
   0x160          WR_WATERMARK        RW     [5:0] high (24), [13:8] low (8)
   0x164          WR_AGE_CAP          RW     [11:0] cycles (256)
   0x168          HIT_CAP             RW     [5:0] (16)
   0x16C          ROW_AGE             RW     [11:0] cycles (512), age at which a
                                             row request may take the aged-row
                                             token
   0x170          REF_CTRL            RW     [3:0] cap, postponed batches (4),
                                             values above 7 act as 7
   0x174          REF_POSTPONED       RW     postponements, both pseudo-channels,
                                             any write clears
   0x178          REF_FORCED          RW     forced batches, both pseudo-channels,
                                             any write clears
   0x180          DRIFT_PERIOD        RW     [23:0] cycles (2800)
   0x184          DRIFT_BUDGET        RW     [15:0] data cycles per period (32)
   0x188          DRIFT_UPDATES       RW     main-tap updates, any write clears
   0x18C          DRIFT_PROBES        RW     probe accesses, any write clears
   0x1C0          ECC_LOG_ADDR        RO     [29:0] byte address of the word
   0x1C4          ECC_LOG_INFO        RW     [7:0] syndrome, [8] uncorrectable,
                                             [31] valid, write 1 to [31] clears
   0x1C8          ECC_CORR_COUNT      RW     corrected words, any write clears
   0x1CC          ECC_UNCORR_COUNT    RW     uncorrectable words, any write clears
   0x200 + 0x20p  PORT_RD_BEATS[p]    RW     R beats sent, any write clears
   0x204 + 0x20p  PORT_WR_BEATS[p]    RW     W beats accepted, any write clears
   0x208 + 0x20p  PORT_RD_BURSTS[p]   RW     read bursts whose first beat was
                                             sent, any write clears
   0x20C + 0x20p  PORT_RD_LAT_SUM[p]  RW     sum of read latencies, each read's
                                             latency counted up to 65,535
                                             cycles, any write clears
   0x210 + 0x20p  PORT_RD_LAT_MAX[p]  RW     largest read latency, each read's
                                             latency counted up to 65,535
                                             cycles, any write clears
   0x400 + 4k     TRAIN_RESULT[k]     RO     training result word k, k = 0..255
   ============== =================== ====== ======================================

The timing registers are at 0x040 + 4k in the order T_RRDS, T_RRDL, T_CCDS,
T_CCDL, T_RC, T_RCDRD, T_RCDWR, T_RAS, T_RP, T_RTP, T_WR, T_RFCPB, T_RREFD,
T_FAW, T_RTW, T_WTR, T_R2RS, T_W2WS, T_REFIPB, RL, WL and RD_LAT. Each holds
its value in bits [7:0], except T_RFCPB and T_REFIPB in [15:0] and RD_LAT in
[5:0].

The read latency of a burst is the number of cycles from its AR handshake to
its first R beat. STATUS.ready is set when the recovery after a reset,
including the refresh sweep, has finished and admission has started.
CTRL.refresh_en, REF_CTRL, REF_POSTPONED and REF_FORCED belong to the refresh
engine (section `Refresh`_). REF_POSTPONED and REF_FORCED add the events of
both pseudo-channels, and two events in one cycle add two. A write to a
counter clears it, and an event in the cycle of the write is counted after
the clear.

STATUS.init_done, train_busy and train_error, CTRL.train_start, TRAIN_INFO
and TRAIN_RESULT belong to the training engine, and DRIFT_PERIOD,
DRIFT_BUDGET, DRIFT_UPDATES and DRIFT_PROBES to the drift tracker. A read of
TRAIN_RESULT[k] returns the training engine's result word k, and writes to
the window are ignored.

The C header sw/cou_hbmc_regs.h gives the offsets, field positions and reset
values of this map.
