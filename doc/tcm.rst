TCM controller and AXI slave: microarchitecture
===============================================

This page describes ``ib_tcm`` (one ITCM or DTCM controller) and ``ib_axi_slave`` (the AXI4
slave into both TCMs), in ``rtl/tcm``. The interfaces are those of ``doc/architecture.rst``
(``ib_fetch_req_t``/``ib_fetch_rsp_t``, ``ib_tcm_req_t``/``ib_tcm_rsp_t``,
``ib_tcm_wide_req_t``/``ib_tcm_wide_rsp_t``, ``ib_err_event_t``).

Modules
-------

====================== ==============================================================
Module                 Function
====================== ==============================================================
``ib_tcm``             one TCM: request decode, banks, responses, error events, snoop
``ib_tcm_bank``        one bank: RAM, SECDED decode and encode, RMW merge, correction
                       register
``ib_tcm_bank_arb``    grants of all banks of one TCM, starvation counters
``ib_tcm_init``        initializer (row counter after reset)
``ib_tcm_scrub``       background scrubber (interval timer, word pointer)
``ib_tcm_err_queue``   per-port error-event queue towards ``err_event_o``
``ib_axi_slave``       AXI4 slave: read path, write path, one port per TCM
``ib_axi_slave_wr``    write path: AW FIFO, W skid buffer, beat issue, records, B
``ib_axi_slave_rd``    read path: AR FIFO, beat issue, records, read data, R
``ib_axi_burst``       beat address generator (INCR, WRAP, beat class)
``ib_axi_tcm_port``    read/write arbitration on one TCM's AXI-side port
``ib_axi_slave_pkg``   beat classes and the default AXI bundle types
====================== ==============================================================

Banks and address mapping
-------------------------

A TCM of ``Bytes`` bytes holds ``Bytes/4`` 32-bit words, each stored as a 39-bit Hsiao SECDED
codeword (``ib_secded_enc``/``ib_secded_dec``, data in bits 31:0, check bits in 38:32) with its
word address folded in (*SECDED code and word address*). The words are interleaved over
``Cfg.TcmBanks`` banks: the bank of a word is the low ``log2(TcmBanks)`` bits of its word
address (byte address bits ``[2+BankBits-1:2]``), the row inside the bank is the next
``log2(Bytes/4/TcmBanks)`` bits. A 64-bit block (fetch block or AXI beat, 8-byte aligned)
occupies the same row of an even bank and the odd bank above it; the bank's least significant
bit is the word's position in the block.

Each bank is one ``ib_ram_1p`` of ``Bytes/4/TcmBanks`` x 39 bits. Under ``IB_ASAP7`` the
wrapper maps it to ``fakeram7_2048x39`` macros (one port, no write mask, read data 0.218 ns
after the clock):

============ ======= ===== ========== ============================== ==============
Config       Bytes   Banks Rows/bank  Macros per bank                Macros, area
                                                                     (both TCMs)
============ ======= ===== ========== ============================== ==============
ftl          128 KiB 4     8192       4, tiled by depth (row bits    32, 107,328 um2
                                      12:11 select the macro)
channel      8 KiB   2     1024       1, half used (no 1024-deep     4, 13,416 um2
                                      39-bit macro exists)
============ ======= ===== ========== ============================== ==============

Requests to different banks proceed in the same cycle. With four banks a 64-bit fetch and a
64-bit AXI beat in different bank pairs, or either of them and a core access outside its
pair, proceed together; all three at once need the AXI beat to use one word only (a 32-bit
beat). With two banks every 64-bit block uses both banks, so a 64-bit fetch excludes every
other access of that cycle, while a 32-bit AXI beat and a core access in the other bank
proceed together.

SECDED code and word address
----------------------------

The check bits of the data word ``d`` at word address ``a`` (the word's offset in its TCM
divided by 4: ``{row, bank}``, at most 16 bits) are

   ``check = D * d  XOR  A * a  XOR  7'h41``

with every product over GF(2), bit ``r`` of a column being its contribution to check bit
``r``:

* ``D``: column ``j`` (data bit ``j``) is the ``j``-th of the weight-three vectors of seven
  bits in ascending order, leaving out ``7'h07``, ``7'h19`` and ``7'h62`` (``doc/common.rst``,
  *SECDED code*); the check bits have the unit vectors as their columns;
* ``A``: column ``k`` (address bit ``k``) is the ``k``-th nonzero even-weight vector with
  bit 6 clear, in ascending order: ``7'h03, 05, 06, 09, 0A, 0C, 0F, 11, 12, 14, 17, 18, 1B,
  1D, 1E, 21``;
* ``7'h41``: an inversion of even weight with bit 6 set, outside the span of ``A``.

The decoder (``ib_secded_dec``) recomputes the check bits from the data bits and the address
the word is read at; the syndrome is their XOR with the stored check bits. Zero: no error; a
column of ``H = [D | I7]``: a single error in that bit, corrected; any other syndrome, and the
all-one codeword whatever its syndrome, is uncorrectable (``double_err_o``). ``err_o`` is the
syndrome's OR, available before the correction.

What the address and the inversion detect:

* A word written at ``a`` and read at ``b`` has the syndrome ``A * (a XOR b)``: of even weight
  (uncorrectable, never miscorrected), and nonzero whenever ``a`` and ``b`` differ in one or two
  bits (the columns of ``A`` are nonzero and distinct). So a stuck or flipped address line of
  a bank, or a read of the neighbouring row, is detected as uncorrectable. Addresses that
  differ in three or more bits can cancel (seven check bits cannot tell 2^16 rows apart); such
  a pair goes undetected when ``A * (a XOR b)`` is zero.
* The all-zero codeword has the syndrome ``A * a XOR 7'h41``: even weight and never zero
  (bit 6), so uncorrectable at every address. The encoder never gives it.
* The all-one codeword has an odd-weight syndrome that may equal a column; the decoder flags
  it uncorrectable by itself (a 39-input AND beside the syndrome). The encoder never gives it
  either (``D`` of the all-one data word has even weight). A valid codeword one bit away from
  all ones whose single error makes it all ones is therefore reported uncorrectable instead of
  corrected.

The D-cache uses the same modules for its data words with the address input at zero
(``doc/dcache.rst``): its all-zero and all-one codewords are invalid as well; a data word
read from a wrong set or way is not detected by the code.

Access pipeline
---------------

Every bank works in two overlapping steps:

1. **Access cycle.** The arbiter (below) gives the bank to at most one user: the initializer,
   the RMW write of the previous cycle, a granted requester (read, full-word write or RMW
   read) or the correction write-back. Every write source is encoded before the bank's
   selects: the core word and the two words of the AXI beat once per TCM (with their word
   addresses), the RMW merge, the correction word and the initializer's zero word in the
   bank (with the bank's word address of the row).
   The row and the codeword of every user but the core are chosen from registers and
   requests (the arbiter names, per bank, the one requester besides the core that can have
   it); the core's ownership of the bank (``core_own``, below) selects in the last
   multiplexer level only, so the core's row, which comes from the execute-stage adder,
   passes one multiplexer to the RAM's address pins. The RAM ignores its write data on a
   read, so the core's codeword is a don't-care when the core reads.
2. **Decode cycle** (the next cycle). The word read is decoded: the data bits as read and the
   error detect (``err``: syndrome not zero) first, then corrected data, single-error and
   double-error flags and syndrome. The result goes to the requester's response (fetch and
   core responses are valid exactly one cycle after the grant, writes included), to the RMW
   merge and to the error events. The AXI-side response (corrected block and ``ecc_err``) is
   registered at the end of the decode cycle and valid two cycles after the grant.

The core port (``ib_tcm_rsp_t``) carries the word as read (``rdata``) and ``err`` from the
RAM and the syndrome tree, and beside them the corrected word (``rdata_corr``) and
``ecc_err``. A load uses ``rdata`` when ``err`` is clear; otherwise the load-store unit
answers one cycle later from a register loaded with ``rdata_corr`` and ``ecc_err``
(``doc/lsu.rst``, *Loads from a word with an error*). The core response path of a load
without error is RAM clock-to-output, the bank multiplexer, the load alignment and the
response multiplexer; the correction (syndrome compare per bit and the flip) is off it, and
the error detect reaches the load-store unit's response valid after the syndrome's XOR tree
and a 7-input OR. The AXI slave takes the TCM's response from that register, not through the
correction logic; an AMO takes ``rdata_corr`` into a register of the load-store unit.

**Read-side timing.** The endpoints that the last placed run (``doc/implementation.rst``, run
6) found after the DTCM's read data were the backend's writeback register (through the
correction, the load alignment and the response multiplexer), the DTCM macros' write data
(through the correction, the RMW merge and the encoder), the load-store unit's reservation
word (its enable came from the load's double-error flag) and the AXI slave (through the
correction). Now: a load takes the word as read and the correction is off its path (a word
with an error costs the load one cycle, ``doc/lsu.rst``); the reservation word loads from
registers only; the AXI slave takes the registered response (one cycle more of AXI
latency); the RMW write's encoder works on the word as read, beside the syndrome, but its
correction and byte merge stay on the path (``doc/known-issues.rst``). No ``make
synth`` was run on this design, so the slack of these endpoints is not measured.

Grants are combinational, and only the core's depends on the core's request.
``fetch_req_ready_o``, ``axi_req_ready_o``, the scrubber's grant, the correction write-back
and the core's ownership of each bank (``core_own``) are formed from registers (bank state,
lock, starvation counters, the core's claims) and from the fetch, AXI-side and scrubber
requests, which come from registers of their requesters; the core's request, whose address
and valid come late from the execute-stage adder (``doc/lsu.rst``, *TCM port selection*),
enters only ``core_req_ready_o``: its bank bits select among the banks it owns. So nothing
that the fetch port, the AXI slave or the scrubber keep (fetch state, the AXI-side port's
FIFO pointers, the scrubber's word pointer and timer) depends on the core's request of the
same cycle. All ready outputs are low until ``init_done_o``.

Arbitration and the starvation bound
------------------------------------

Each requester asks for a bank mask (fetch: two banks; core: one; AXI: the banks of the words
with an enabled byte; scrubber: one) and is granted all of its banks or none. On each bank the
priority is, highest first:

== ===================================== ===================================================
#  User                                  Note
== ===================================== ===================================================
1  RMW write                             the merge of a partial write granted last cycle
2  core with priority                    its request on the bank was refused last cycle (a
                                         claim), or the request is marked ``urgent``, or
                                         the core lost ``TcmStarveLimit`` cycles in a row
                                         (the last two: on every bank)
3  correction write-back                 passes the core with priority only while a plain
                                         read is decoded on the bank (see below)
4  AXI side, starved
5  scrubber, starved
6  fetch                                 no counter (see below)
7  AXI side
8  scrubber
9  core                                  owns the bank when no user above takes it
== ===================================== ===================================================

A requester is blocked by the *requests* of the users above it, not by their grants, except
the core: it owns a bank (``core_own``) when no RMW write, write-back, fetch, AXI-side or
scrubber grant takes it, and its request is granted when its bank is one it owns. The core's
priority is decided from registers only: a claim register per bank (``core_claim_q``, set by
a core request refused on that bank) and the core's starvation counter, and the ``urgent``
flag of the request, which the load-store unit forms from registers. None of them uses the
core's bank or valid of the same cycle, so the other grants wait for no part of the core's
request. A starvation counter (core, AXI side, scrubber) counts the cycles its requester
asked and lost; a grant or a cycle without request clears it. The fetch port yields to the
core with priority, to the bank-internal writes and to starved requesters: core requests
depend on fetched instructions (a load loop runs out of queued instructions, a store buffer
runs empty), so the fetch cannot be held off for long.

The price of taking the core's request out of the other grants is that a core request meets
every other request of its bank at its lowest priority: a core read that collides with a
fetch block, an AXI beat or a scrubber read on its bank is refused once and granted in the
next cycle (the claim). Without a collision it is granted at once, so with the AXI side
idle a DTCM load costs what it did before.

**Core bound.** A core request refused on a bank in cycle *t* has priority on it in *t+1*,
where it loses only to an RMW write or to a write-back that passes it. An RMW write in *t+1*
needs a partial write granted in *t*; a write-back passes it in *t+1* only if a plain read
was granted in *t*. In *t+1* the bank is taken by that write, so nothing is granted in
*t+1*, and in *t+2* neither condition holds: the core wins. A core request held stable
therefore waits at most 2 cycles, whatever the AXI, scrubber and ECC activity
(``a_core_claim_wait_bound`` in ``ib_tcm``), within the specification's 4
(``TcmStarveLimit + 1`` in both shipped configurations, ``a_core_wait_bound``); an urgent
request is granted in its first or second cycle. The argument needs only the bank of the request in *t*, *t+1* and
*t+2*.

Worked timing (one DTCM bank, the longest wait):

===== ================================== ==================================== ============
Cycle Bank user                          Core request                         Claim
===== ================================== ==================================== ============
t     AXI side: partial write (RMW read) new load, refused (lowest priority)  0 -> 1
t+1   RMW write of that beat             loses although it has priority       1 -> 1
t+2   core                               granted: waited 2 cycles             1 -> 0
===== ================================== ==================================== ============

**AXI bound.** Once the AXI side is starved only the core with priority, RMW writes and
write-backs can take its banks. The core has priority on a bank only in the cycle after it
lost it, or when urgent or starved; a request held stable waits at most ``TcmStarveLimit +
4`` cycles, 8 more when it meets the lock of a core AMO (*Locked read-modify-write*;
``a_axi_wait_bound``). A tight fetch or load loop therefore cannot starve the AXI side. With
the core idle the AXI side loses its banks only to its own RMW writes, write-backs and the
scrubber (one read per ``TcmScrubInterval`` cycles).

Read-modify-write
-----------------

A core store with ``be != 4'hF``, or an AXI word with some but not all strobes set, is a
partial write. Its grant is an RMW read; in the decode cycle the enabled bytes are merged
into the corrected word, re-encoded and written back to the same row through the same bank
port (the RMW write has the highest priority, so it always happens in that cycle). The check
bits of the merge are encoded from the merge of the word as read (enabled bytes from the
write, the others from the RAM), in parallel with the syndrome; because the code is linear, a
single error in a kept data bit ``j`` changes them by column ``j``, which is the syndrome, so
the syndrome is XORed in when the correction flips a kept bit (``a_merge_code`` checks the
result against the encoding of the corrected merge). The RAM data path of the decode cycle is
therefore clock-to-output, syndrome, correction and byte merge (data bits) or the flip select
(check bits), and the write multiplexer into the RAM's input, one cycle; the encoder's XOR
trees run beside the syndrome's. A single error in the old word is
repaired by this write; a double error drops the write (nothing is written), the response
carries ``ecc_err`` (SLVERR for the AXI side) and an uncorrected event is reported.

A core partial write (a byte or halfword store from the store buffer) that finds a double
error has retired, so its bytes are lost: the bank reports it (``rmw_lost_o``) and the core
port's event is fatal, with ``src`` = ``ERR_SRC_TCM_RMW``, the word's address, the syndrome
and the store's byte enables (``doc/fault.rst``: a fatal event requests the NMI at reset). An
AXI-side partial write that finds one is answered SLVERR and reported as an uncorrected
``ERR_SRC_*_AXI`` event.

The correction and the merge are still in the decode cycle, on the path from the RAM's read
data to its write data (``doc/known-issues.rst``).

Cost: a partial write holds its bank for two cycles. A stream of partial writes to one bank
runs at one every two cycles; a stream that alternates banks (an INCR burst of 64-bit beats
over the bank pairs of four banks, or of 32-bit beats over two banks) runs at one a cycle,
because each beat's RMW write shares the cycle with the next beat's read of the other banks.
An AXI beat whose two words are full and partial writes the full word at once and merges the
other.

Locked read-modify-write
------------------------

The load-store unit performs an AMO on a DTCM word as a read with ``lock`` set
(``ib_tcm_req_t``) and, two cycles after the read's response, a full-word write of the new
word. The grant of a locked read sets the lock of its bank (``lock_q``, a register); until
the core port's next grant, which is the AMO's write, the arbiter (``ib_tcm_bank_arb``,
``lock_i``) gives that bank to no AXI-side or scrubber request, starved or not, exactly as if
an RMW write held it. Their starvation counters keep counting, so the AXI side and the
scrubber are starved when the lock ends and go before the core. A locked read whose response
carries ``ecc_err`` is not followed by a write (the AMO faults): that response releases the
lock. The lock lasts from the read's grant to the write's grant: four cycles without
contention, more only while an RMW write or a correction write-back of the bank delays the
write (asserted: at most 8). An AXI-side request that meets a lock therefore waits up to 8
cycles longer than its bound without one (``a_axi_wait_bound``: ``TcmStarveLimit`` + 4 + 8),
once per request: it is starved when the lock ends and goes before the core's next locked
read. Other banks, and the fetch port of the ITCM, are not affected.

Single errors: correction write-back
------------------------------------

Every read returns corrected data. A plain read (fetch, core load, AXI read, scrubber) that
finds a single error loads the bank's one-entry correction register with the row and the
corrected word, encoded, at the end of its decode cycle. The register is written back when
the bank is free of higher users (priority 3 above), normally in the next cycle. A full-word
write or an RMW write to that row first drops the register (its data would be stale). A
plain read that decodes while a full-word write to the same row is granted loads the
register all the same (the load does not wait for that cycle's grants), and a one-bit flag
registered in that cycle marks the loaded word stale: in the next cycle the register counts
as empty, so the stale word is neither written back nor reported as held.

The register never overflows: it loads at the end of cycle *t* only after a plain read
granted in *t-1*. If it is occupied in *t* and not written back in *t*, then either an RMW
write has the bank in *t* (its partial write was granted in *t-1*, so no plain read was, and
nothing loads) or the core with priority has it, which the arbiter allows only when no plain read
is decoded in *t* (again nothing loads). ``a_wb_no_overflow`` in ``ib_tcm_bank`` checks it.

Error events
------------

Each bank reports, in its decode cycle, a corrected event (single error) or an uncorrected
event (double error) with the requester that read it. ``err_event_o[0..3]`` carry the events
of the fetch port, core port, AXI side and scrubber, one a cycle each, registered: an event
appears two cycles after the grant of the access that found it (later if queued). The event
address is the byte address of the word (``Base`` included), the syndrome is the raw 7-bit
syndrome, and ``src`` is ``ERR_SRC_ITCM_*`` or ``ERR_SRC_DTCM_*`` (``IsItcm``), or
``ERR_SRC_TCM_RMW`` for a lost core partial write (``fatal`` and ``be`` set). The other
fields (``way``, ``id``, ``master``) are zero.

* A single error is reported once: a second read of the same row while its correction is in
  the correction register is not reported again, and after the write-back the word is clean.
  This holds for any requester, including a fetch on a path the core later discards, a core
  load that is killed by a trap or whose data the load-store unit takes from its store
  buffer, and the read of a partial write: the TCM corrects, writes back and reports every
  error it reads, whatever becomes of the data. Neither the TCM nor the core traps on a
  corrected error.
* A double error is never written back, so every access that reads the word reports it
  again (each such access also gets the error in its response). Whether it traps is the
  requester's decision: a fetch marks the halfwords it covers and the frontend traps only
  when such an instruction reaches writeback, the load-store unit traps only for a load or
  AMO that uses the word, and the AXI side answers SLVERR.
* A partial write (core byte or halfword store from the store buffer, or an AXI word with
  some strobes) whose read finds a double error writes nothing: the word keeps its
  uncorrectable codeword, so that every later read reports it again and a later load traps
  (``doc/lsu.rst``, *Buffered stores that meet a double-bit error*). For the AXI side the
  uncorrected event carries ``ERR_SRC_*_AXI`` (and the beat SLVERR). The core's store has
  retired, so its event is the fatal ``ERR_SRC_TCM_RMW`` event with ``be`` = the store's byte
  enables (``uncorrected`` and ``fatal`` both set), on the core port's event output.
* The 64-bit ports can find two errors in one access. Their queue (``ib_tcm_err_queue``,
  four entries, lower word first) takes two a cycle and gives one; the port is granted only
  while the queue holds at most two entries, which keeps room for the access in decode and
  the one being granted. The core and scrubber ports find at most one a cycle and use a
  register.

Initializer
-----------

``ib_tcm_init`` runs from ``rst_ni``, which in ``ib_top`` is the power-on reset
(``doc/integration.rst``): in each of ``Bytes/4/TcmBanks`` cycles it writes the codeword of
data 0 at that word's address (``A * a XOR 7'h41`` as check bits, encoded in each bank) to one
row of every bank in parallel, 8192 cycles in
ftl and 1024 in channel. Until it is done every ready output is low (requests wait, nothing is
dropped) and the scrubber is idle; ``init_done_o`` then rises and stays high. A core reset
resets nothing of the TCM: ``core_on_i`` (in ``ib_top`` the core reset's guard, a register
that falls one cycle before the core's flops are cleared and rises one cycle after their
release, ``doc/integration.rst``) closes the fetch and core ports while it is low. The core's
requests, urgency and claims then reach neither the arbiter nor a bank: no core request is
granted, its row, codeword and byte enables reach no RAM pin (the core owns no bank) and no
register, and the lock of an AMO's locked read-modify-write ends at the next edge, so that a
core reset between the AMO's read and its write does not hold the AXI side off that bank. A
core access granted before ``core_on_i`` falls completes, its read-modify-write write
included (from the bank's registers); the words, the scrubber, the arbiters and the AXI side
keep running.

Scrubber
--------

``ib_tcm_scrub`` requests a read of the next word (word addresses in order, all banks,
wrapping) ``scrub_interval_i`` cycles after its previous read was granted (0 turns it
off). ``scrub_interval_i`` is an input of ``ib_tcm`` for a register of the fault collector (on the
core reset); the TCM registers it while ``core_on_i`` is high and holds it while it is low,
so a new value applies one cycle after it is written, to the count in progress (a count
already past it makes the read due at once), and the register's clear at a core reset
reaches the scrubber only once the core-side ports open again. The scrubber has the lowest
priority, rising above the core and the AXI side once starved, so it progresses under any traffic at a cost of one bank cycle per interval. Its reads are plain
reads: a single error is written back through the correction register, every error is
reported with the scrubber as source. A full pass takes ``Bytes/4 * TcmScrubInterval``
cycles: 33.6 M cycles (79 ms at 425 MHz) for a 128 KiB TCM with the interval of 1024.

Error injection
---------------

``inject_i`` (``ib_err_inject_t``) comes from the fault collector's ``INJ_MEM_*`` registers
(``doc/fault.rst``, on the core reset). While ``armed``, ``core_on_i`` is high and ``addr``
lies in this TCM, the bank of the word flips
the bits of ``mask`` in the codeword of the next access of the selected kind to its row:

* ``on_write`` = 0: the next read of the word (fetch, core, AXI side, scrubber, or the read of
  a partial write) decodes the codeword with ``mask`` flipped; the stored codeword is not
  changed (a single error is corrected and written back as usual, so the word stays clean);
* ``on_write`` = 1: the next full-word write by the core or the AXI side, or the RMW write of
  a partial write, stores its codeword with ``mask`` flipped (the initializer and correction
  write-backs are not taken).

``inject_done_o`` pulses in the cycle after that access. The injection then acts no more
until ``armed`` falls (the collector clears ``ARM`` one cycle after ``done``). The read flip is
one XOR of a registered mask on the RAM's read data; the write flip follows the codeword
select.

AXI-side write snoop
--------------------

``snoop_valid_o`` is high in the cycle after the grant of every AXI-side write (the cycle in
which the write's response is valid and its RMW write, if any, happens), with
``snoop_addr_o`` the 8-byte aligned address of the block (``Base`` included). It is a
register output; the load-store unit uses it to clear a matching LR reservation.

AXI slave
---------

The slave has independent read and write paths, so reads and writes proceed in parallel; each
TCM's AXI-side port is shared by the two through ``ib_axi_tcm_port`` (round robin when both
request it; a path that is offered and not taken keeps its turn). The port takes a request
into a two-entry FIFO while that FIFO and the FIFO of response tags have room (registered
"not full"); the FIFO's head is the TCM request, held stable until granted. So the paths'
FIFOs, skid buffers and burst counters advance from registers and never from the TCM's
grant: the grant ends in the port FIFO's read pointer and count. (The grant no longer
depends on the core's request of the same cycle, *Arbitration and the starvation bound*;
the FIFO keeps the paths' state off the arbitration all the same.) Each path is in order: every burst is answered in order, which keeps the
AXI order per ID.

Write path::

   AW --> AW FIFO (2, fall-through) --> burst generator --+
                                                          +--> issue --> TCM request
   W  --> skid buffer (2) --------------------------------+      |
                                                                 +--> record FIFO (4)
   TCM response (ecc_err) --> response FIFO (4, fall-through) --+--> completion --> B FIFO (2)
                                                                                      --> B

Read path::

   AR --> AR FIFO (2, fall-through) --> burst generator --> issue --> TCM request
                                                              |
                                                              +--> record FIFO (4)
   TCM response (data, ecc_err) --> data FIFO (4, fall-through) --+--> completion --> R FIFO
                                                                                  (2) --> R

* **Burst generator** (``ib_axi_burst``). Holds one burst; gives one beat a cycle with its
  address, active byte lanes, last flag and class: ITCM, DTCM, DECERR (outside both) or
  SLVERR (unsupported burst). The first INCR beat may be unaligned; later INCR beats are
  size-aligned; WRAP beats wrap at ``(len+1) << size``. The address is incremented over all
  32 bits and each beat's class is decoded from its own address, so a burst that runs out of
  a TCM gives DECERR beats from there on. The next burst is taken in the cycle the last beat
  is issued, so bursts follow back to back.
* **Issue.** A write beat needs a W beat; a beat inside a TCM needs the TCM port's ready. The
  TCM request is the 8-byte block address, the byte enables (write: strobes masked by the
  active lanes; read: the active lanes, so only the words the beat needs are read and
  checked) and the data. With a 32-bit bus (channel) the beat uses the half of the block that
  address bit 2 selects: the enables of the other half are zero and the write data is
  replicated. Error beats need no TCM request.
* **Records.** Every issued beat pushes a record (ID, last, class, half). Records complete in
  order: a TCM beat when its response is there, an error beat at once. Because every TCM
  response belongs to a held record, the response FIFOs (as deep as the record FIFO) cannot
  overflow, though the TCM responses have no ready. A path sends requests to one TCM at a
  time: switching waits until the other TCM's responses are back, so responses return in
  request order whatever the TCM latency.
* **Responses.** The TCM answers an AXI-side request two cycles after its grant (from a
  register after the correction); the record and response FIFOs hold five entries and the
  TCM port's tag FIFO four (two requests queued, two granted), so one beat a cycle still
  flows. R carries the TCM data (64-bit, or the selected half) with OKAY or, for a
  double error in a word the beat reads, SLVERR; error beats carry zero data and their class.
  B carries the worst class of its burst: DECERR over SLVERR over OKAY; a double error in an
  RMW of the burst gives SLVERR.

================================== =========================================================
Request                            Answer
================================== =========================================================
INCR, WRAP of 2/4/8/16 beats,      per beat; OKAY, or SLVERR on a double-bit error
inside a TCM
beat outside both TCMs             DECERR, no access; W beats still taken, one B; reads
                                   give ``len+1`` R beats
FIXED or reserved burst type       SLVERR on every beat (W beats taken, one B)
WRAP of another length, WRAP start SLVERR on every beat
not size-aligned, size above the
bus width
AxLOCK (exclusive)                 done as a normal access, OKAY (no exclusive monitor; an
                                   exclusive write thus reports failure, as the AXI4
                                   specification allows)
AxCACHE, AxPROT, AxQOS             ignored
================================== =========================================================

Throughput and latency: one W beat and one R beat a cycle while the TCMs grant (one beat a
cycle of each into different TCMs; into the same TCM the two paths share its port). Every
AXI ready and valid output comes from a register (FIFO, skid buffer). With the TCM granting
at once, a beat's request enters the port FIFO in the cycle after its handshake and is
offered to the TCM in the cycle after that; BVALID and the first RVALID come five cycles
after the last W handshake and the AR handshake (four before the AXI-side response was
registered). The port FIFO keeps one request a cycle
flowing while the TCM grants at once: it holds one entry in the steady state and fills to
two only while the TCM refuses. Up to two further bursts wait in each address FIFO behind the
one being issued.

Concurrent assertions in ``ib_axi_slave`` check the AXI4 handshake rule (a source keeps VALID
high and the payload stable until the handshake) on the master's AW, W and AR channels and on
the slave's B and R channels, that valids and readys are never unknown, and that the TCM
requests are held stable until taken.

What was run
------------

For the address-folded code, the injection port, the fatal RMW event and the read side of
this page (raw word and error detect on the core port, registered AXI-side response): the
unit bench's tests axi_basic, axi_random, mixed, ecc, ecc_guard, ecc_addr (new), reset and
perf on ftl and channel, all passing (perf: 1.000 DMA write beats a cycle with the core idle
and a longest core wait of 2 cycles under DMA, both configurations, as before); ``tb_secded``;
at the top level, on ftl and channel, ecc_load, ecc_fetch, ecc_axi, ecc_scrub, ecc_burst,
ecc_race, ecc_stress, fault_ecc_guard, fault_campaign_1 to _3, fault_log, fault_inj_mem,
fault_inj_tcm (passing now), fault_rmw_lost and fault_load_cycles (new), load_use,
dtcm_stress, dma_bank_stress, lrsc_dma, amo_dma and random_mem_1 to _4, all passing;
Verilator ``--lint-only -Wall``, slang, Verible and the Yosys elaboration on both
configurations. ``make bench`` (ftl) before and after gave the same figures but one:
``ftl_ipc`` 1.314, ``alu_pair_ipc`` 1.992, ``dma_write_beats_per_cycle`` 1.000,
``dtcm_core_wait_max_cycles`` 2, ``dcache_load_hit_use_cycles`` 3.00 (equal to DTCM's),
``fault_campaign_logged`` 120 of 120; ``icache_hit_fetch_ipc`` went from 1.933 to 1.962
(the program is loaded through the AXI slave before the core starts, so the start and with it
the memory agent's random latencies moved; that program makes no TCM access in its window).
No ``make synth`` was run: the slack of the read-side endpoints is not measured. For the RMW
write's check bits (encoded from the word as read, corrected by the syndrome) the unit bench's
tests above ran with ``a_merge_code`` on; with the syndrome term forced to zero on a copy of
the source, ecc failed on ftl on that assertion. The same top-level tests, dtcm_drain_force,
dma_stress and random_memdma_1 passed on both configurations after it, and ``make bench``
gave the figures above again.

For the ownership arbitration (the core's request only selects among the banks it owns; a
refused core request has priority on its bank in the next cycle; the fetch, AXI-side and
scrubber grants, the write-back and ``core_own`` from registers and the other requests
only): Verilator ``--lint-only -Wall``, slang and the Yosys elaboration on both
configurations, and the unit testbench's tests axi_basic, axi_random, mixed (with
speculative core reads that are withdrawn or replaced after a refusal), ecc, ecc_guard,
reset and perf on ftl and channel, all passing, with the assertions of ``ib_tcm_bank_arb``
(``a_own_exclusive``, ``a_core_prio_wins``) and ``ib_tcm_bank`` (``a_core_owns``,
``a_own_alone``) on. The perf test's figures (``make build/test/tcm/perf_ftl.result``,
``perf_channel``), before and after:

=================================================== ============= =============
Figure (unit bench)                                 ftl           channel
=================================================== ============= =============
DMA write beats per cycle, core idle                1.000, 1.000  1.000, 1.000
longest core DTCM wait under DMA, cycles            2, 1          2, 1
DMA write beats per cycle with core traffic         0.690, 0.930  0.700, 0.930
DMA write beats per cycle, core request every cycle 0.493, 0.877  0.492, 0.845
ITCM DMA beats per cycle with fetch and core        0.368, 0.396  0.269, 0.250
=================================================== ============= =============

The AXI side gains under core traffic because a core request no longer takes a bank from an
AXI beat in its first cycle. ``a_core_claim_wait_bound`` in ``ib_tcm`` checks the 2-cycle
bound of *Core bound*. With the claim removed on a copy of the source (``core_claim_d`` tied
to zero), the top-level tests dtcm_drain_force and dma_bank_stress (ftl) still passed before
that assertion existed, with a longest core DTCM wait of 4 cycles held by the starvation
count; with the assertion, mixed and perf of the unit testbench (ftl) fail on it. The top-level runs are listed in ``doc/lsu.rst``
(*Verification status*).

For the guards of the correction register (the stale flag of a word loaded while a full-word
write of its row is granted, and the two drop terms: an RMW write or a full-word write of the
row held): the unit testbench's test ecc_guard on ftl and channel, passing. For words in
every bank of both TCMs, with a single-bit error injected, the core port issues a read and
then, back to back, a full-word write (granted in the read's decode cycle), a byte write (its
RMW write follows in the next cycle), or a full-word write to another bank and then an urgent
full-word or byte write of the word (which beats the pending write-back, so the register is
occupied at its grant); a later read must give the written data (scoreboard), and the
assertions ``a_itcm_wb_latest``/``a_dtcm_wb_latest`` of the testbench top check every
write-back against the last data written to its row through the RAM port. Each guard was
removed in turn on a copy of the source (stale flag forced to 0; each drop term replaced by
0) and ecc_guard failed on ftl each time, on those assertions.

For the scrubber's interval input (``scrub_interval_i``): ``make test`` (every unit and
top-level test, both configurations) with the input driven by ``Cfg.TcmScrubInterval``.
dtcm_drain_force lowers the interval to 2 through the fault collector's register while it
runs (passing). scrub_intvl_raise raises it from 2 to 1024 and back, 64 times, while scrub
reads wait behind host writes to their bank: it fails on both configurations, because a
read that was requested and not granted is withdrawn when the new interval is above the
count (``a_req_held`` in ``ib_tcm_scrub``; ``doc/known-issues.rst``).

For the locked read-modify-write (the bank lock of ``ib_tcm``, ``lock_i`` of
``ib_tcm_bank_arb``): the unit testbench's tests axi_basic, axi_random, mixed, ecc, reset and
perf on ftl and channel, all passing. In mixed, one in ten core reads is a locked read followed
by its write, and the port monitor checks that no AXI-side access that uses the locked bank is
granted between them (it saw 300 to 570 cycles of AXI-side requests waiting on a locked bank
per TCM and configuration, and no violation). perf: 1.000 DMA write beats a cycle with the core
idle and a longest core wait of 2 cycles under DMA, on both configurations. At the top level:
lrsc_dma, isa/a, dtcm_stress, dma_bank_stress, dma_stress, dma_poll, ecc_load, ecc_race,
ecc_axi, ecc_burst, ecc_stress, store_buffer and the random_mem, random_memdma and random_any
tests (seeds 1 and 2) on both configurations, all passing with the assertions on
(``a_lock_excludes_axi``, ``a_lock_excludes_scrub``, ``a_lock_bound``, ``a_axi_wait_bound``).
The scrubber's exclusion is checked by the assertion only: at the configured interval of 1024
cycles no run met a scrubber read on a locked bank that a test could observe.

For the current design of these modules (write sources encoded before the bank selects, the
core's grant in the last gate and multiplexer level, the stale flag of the correction
register, the urgent core request, the AXI-side request FIFO in ``ib_axi_tcm_port``): the
unit testbench's tests axi_basic, axi_random, mixed, ecc, reset and perf on ftl and channel
(all pass; perf: 1.000 DMA write beats a cycle with the core idle on both, longest core wait
2 cycles under DMA), the top-level tests listed in ``doc/lsu.rst`` (*Verification status*),
Verilator ``--lint-only -Wall``, slang and the Yosys elaboration on both configurations, and
``make synth`` (ftl, slow corner): setup still fails there (worst slack -195 ps). No failing
endpoint is left in the AXI slave or in the correction registers; the remaining failing
endpoints (RAM inputs, decode-cycle registers, the scrubber's word pointer, the frontend's
fetch state) all follow the core's same-cycle request, whose valid reaches the load-store
unit late in that run. The smoke-simulation figures that follow were measured on the design
before these changes.

The figures on this page come from the design's own smoke simulation (Verilator 5.052, both
configurations, several seeds, assertions on, random initial state); the unit testbench is
written separately from this specification. In it: 64-bit full-strobe INCR writes into DTCM
with the core idle ran at 1.000 beats a cycle (ftl; channel with 32-bit beats likewise);
64-bit writes with both words partial (RMW) at 0.999; with the scrubber at an interval of 8
cycles, 0.91 to 0.95. Under continuous single-beat partial AXI writes into the core's bank
pair with back-to-back core loads and stores and injected single-bit errors, the longest core
wait was 4 cycles. Verilator ``--lint-only -Wall``, slang and Yosys (``read_slang``,
``proc``, ``check -assert``) ran on both configurations without findings.
