I-cache (ib_icache): microarchitecture
======================================

The I-cache serves every fetch outside ITCM (the Memory region at 0x8000_0000, the only other
region that may be fetched; ``doc/architecture.rst``, "Memory map") over the AXI4 read-only
instruction master. Its frontend port is ``ib_ic_req_t`` / ``ib_ic_rsp_t``, its maintenance
port ``ib_maint_req_t``, its error interface ``ib_err_event_t`` and ``ib_err_inject_t``
(``doc/architecture.rst``, "Interfaces between units"). Tag initialization after reset and
line invalidation follow the reference document *VSRV1 and VSRV2 RISC-V Cores: Architecture,
Design and Implementation*, "Icache", "Cache Initialization and Control": the tag memories are
cleared by a walk before the cache accepts a request. Everything else on this page (the line
fill buffers, critical-word-first refill, prefetch, parity and its recovery) is this design's
own.

Files (``rtl/icache/icache.f``):

===================== ========================================================================
File                  Contents
===================== ========================================================================
ib_icache.sv          lookup and skid registers, port grants, tag and data parity checks,
                      lookup decision (hit, refill, refetch after a parity error), response,
                      error events
ib_icache_port.sv     the arrays' one port: writer and reader priority, write codewords and
                      write injection, the arrays
ib_icache_arrays.sv   tag and data arrays of every way (``ib_ram_1p``), tag padding
ib_icache_walk.sv     tag walk after reset and for maintenance, its record of the sets to
                      visit, maintenance handshake, parity invalidation register
ib_icache_prefetch.sv next-line prefetch chain (probe, allocation, 4 KiB stop)
ib_icache_way_ctrl.sv record of each way's last failing entry, ways in use (stuck bits)
ib_icache_tag_cmp.sv  F2 tag parity check and compare, free way, tag read injection
ib_icache_lfb.sv      line-fill buffers (one per outstanding AXI read), AR register, R beat
                      routing by ID, write of a complete line into the arrays
ib_icache_plru.sv     tree pseudo-LRU state in flops, registered update with per-bit enables
===================== ========================================================================

Geometry
--------

=============================== =========================== ===========================
                                ftl                         channel
=============================== =========================== ===========================
size, ways, line                32 KiB, 4, 32 bytes         4 KiB, 2, 32 bytes
sets, tag bits                  256, 19                     64, 21
tag array per way               256 x 32 (valid, tag and    64 x 25 (valid, tag and
                                parity in 21 bits):         parity in 23 bits):
                                1 x fakeram7_256x32         1 x fakeram7_64x25 (an exact
                                                            small shape of ``ib_ram_1p``,
                                                            below its flop limit)
data array per way              2 x 1024 x 34 (word, one    2 x 256 x 34:
                                parity bit per halfword):   2 x fakeram7_256x34
                                8 x fakeram7_256x34
pseudo-LRU                      768 flops                   64 flops
line-fill buffers, AXI reads    4 (``IcacheFillBufs``)      2
AXI beats per line              4 x 64 bits                 8 x 32 bits
=============================== =========================== ===========================

Every array is an ``ib_ram_1p`` (one port, synchronous read); the macro is chosen by the
wrapper. ``ib_icache`` and ``ib_icache_lfb`` stop elaboration when ``IcacheWays`` is not 1, 2
or 4, ``IcacheLineBytes`` is not 32, ``AxiDataWidth`` is not 32 or 64, or ``IcacheFillBufs`` is
outside 1..16; ``ib_cfg_check`` keeps ``IcacheFillBufs`` within ``AxiMaxReads``.

Lookup and hit timing
---------------------

A request accepted in cycle *t* (F1) reads the tag array and the addressed 64-bit data word
of every way in *t*. In *t+1* (F2) the tags are checked for parity and compared, the hit way's
data selected and its parity checked, and a hit answers with the block into the response
register, from which ``rsp_valid_o`` and ``rsp_o`` leave in *t+2*: one cycle more than the
ITCM's F1/F2 timing (ITCM fetches do not pass here and keep it), one block a cycle
(``icache_throughput`` measures 0.999 blocks a cycle on ftl, 0.988 on channel, over 2 KiB and
256 blocks of hits). Every answer (hit, line-fill buffer, bus error outside Memory) goes
through the register, so responses stay in order; an answer in a kill cycle is not sent, and a
response presented in a kill cycle (answered the cycle before) is dropped by the frontend,
whose response FIFO is flushed in that cycle.

The oldest unanswered request sits in the lookup register; a request accepted while it waits
goes into one skid register, and ``req_ready_o`` is low while the skid is full. Requests are
answered strictly in order, each with its ``tag``. ``req_ready_o`` depends on registers only.
The arrays have one port, shared in this order: the tag walk, a parity invalidation, a refill
write, a re-read of the lookup, a prefetch probe (tags only), the incoming request. A request
accepted in a cycle in which a write owns the arrays is not read; it is answered from its
line-fill buffer or re-read when it becomes the lookup. A request that moves from the skid to
the lookup is re-read as well, unless a buffer holds its line.

Miss handling
-------------

A lookup that misses in the arrays and in the buffers allocates a line-fill buffer (when one
and the AR register are free; else it waits) and issues a WRAP burst of one line that starts
at the beat of the missed block. Each beat is stored at its position in the buffer and is
readable in the next cycle: the critical block answers the waiting request as soon as it is
there, and later requests for the same line are answered from the buffer as their beats
arrive, before the line is written into the arrays. A complete line whose beats all answered
OKAY is written into its way (chosen at allocation: the first invalid or parity-failing way of
the set, else the pseudo-LRU victim), one 64-bit block a cycle, the tag (valid) in the last
cycle, so the arrays never hold a valid tag over a partial line; the buffer is freed after
that cycle. While a buffer holds a line no second buffer is allocated for it and the line is
not in the arrays, so no line is ever held twice.

``kill_i`` (every redirect) drops the lookup, the skid and a request accepted in the same
cycle. Buffers are not affected: a refill that a redirect made useless completes and is
written, and later fetches of that line hit.

Prefetch. After a demand miss, and after the first fetch that uses a prefetched line, the
cache probes the following lines one after the other (up to ``IcacheFillBufs - 1`` lines, at
most 3): a probe reads the tags of the line's set (in a cycle of a refill's data write, when
the tag arrays are free, or before the next incoming request), and a line that neither the
arrays nor a buffer hold is read into a free buffer with an INCR burst from beat 0, provided
a buffer beyond the demand reserve is free (with more than two buffers, one is kept for demand
misses; with two, as on channel, a prefetch may take the second, and a demand miss then waits
for the first line to complete). The chain stops at a 4 KiB boundary
(the next line is in another page, where software places PMP regions for code at a granularity
of 4 KiB or coarser; a PMP region boundary inside a page is not seen by the prefetch) and at
the end of the Memory region. Each buffer uses its own AXI ID (its index); R beats of
different IDs may arrive in any order and interleaved, and are routed by RID. ``RREADY`` is
always high.

Measured by ``icache_throughput`` (AXI latency 1 to 8 cycles, ``ARREADY`` always high): a
sequential stream that misses runs at 0.476 blocks a cycle on ftl (64-bit AXI, one block a
beat, four line-fill buffers) and 0.291 on channel (32-bit AXI, at most 0.5 blocks a cycle;
two line-fill buffers, so one line of prefetch ahead of the demand miss; 0.384 with the four
buffers it had before ``IcacheFillBufs``).

AXI4 instruction master
-----------------------

========== =====================================================================================
Field      Value
========== =====================================================================================
ARID       index of the line-fill buffer (0 .. ``IcacheFillBufs - 1``)
ARADDR     line address plus the missed beat's offset (WRAP) or the line address (INCR)
ARLEN      beats per line minus 1 (3 on ftl, 7 on channel); ARSIZE the full bus width
ARBURST    WRAP for a demand miss, INCR for a prefetch
ARCACHE    1111: write-back, read- and write-allocate (normal cacheable memory)
ARPROT     [2] = 1 instruction, [1] = 0 secure, [0] = 1 unless the fetch is in U-mode
ARLOCK     0; ARQOS 0
========== =====================================================================================

SLVERR or DECERR on any beat: the line is not written into the arrays and the buffer is freed
once the burst is complete; every fetch answered from it gets ``bus_err`` for the words of an
error beat, a precise instruction access fault only if such an instruction reaches writeback.
A later fetch of the line misses and reads it again. The error response is logged by the
instruction master's timeout unit (``ERR_SRC_AXI_READ``, ``master`` = 1, ``doc/fault.rst``);
the I-cache sends no event for it.

Parity and recovery
-------------------

Each tag entry has one even parity bit over valid and tag; each 32-bit data word one even
parity bit per halfword. In F2:

* a way whose tag fails parity never hits; it is invalidated (one tag write in the next cycle)
  and reported as a corrected event (``ERR_SRC_ICACHE``, the line address, ``way``); the
  lookup continues as a miss or a hit of another way;
* a data parity error in the hit way invalidates the way, reports a corrected event (the
  address of the 32-bit word that fails parity, the low word of the 64-bit block when both
  fail; ``way``) and refetches the line as a miss into the same way; the fetch is answered
  from the line-fill buffer as its beats arrive.

Parity never answers ``bus_err``: every parity error is recovered by a refetch, so a transient
error never traps, however often the line failed before, and a lookup dropped by a redirect
(a wrong path) leaves nothing behind but the invalidation. A refetched (corrected) parity
event has syndrome 1.

Stuck bits. Each way records the entry of its last parity error: the tag of a set, or one
64-bit data block of a set. A clean read of the recorded entry (a lookup of the set whose tag
in that way passes parity, or a hit of the block in that way without a data error) clears the
record. An error on the recorded entry again, after the invalidation and refill that followed
the first one and before any clean read of it, is taken as a stuck bit: the way is taken out
of use until reset. It never hits again, is never chosen for a refill (the refetch of the
failing line goes to the lowest other way in use), and its tag errors are no longer reported.
The disabling error is reported as one uncorrected event (``ERR_SRC_ICACHE``, ``way``,
``syndrome`` = 3: bit 0 parity, bit 1 way taken out of use) instead of its corrected event, and
``way_disabled_o`` shows the ways out of use. The last way in use is never disabled: its
repeated errors are refetched and answered from the line-fill buffer, one corrected event each.
A lookup that ``kill_i`` drops in its compare cycle neither records an entry nor disables a
way. A stuck bit therefore costs one way (or, on the last way, a refill of the failing line at
each of its fetches), never a trap and never a hang.

Status. ``way_disabled_o`` is meant for the cache-control registers' ``STATUS`` register
(``doc/registers.rst``, "Cache-control registers"; ``ib_cache_ctrl``), one bit per way; it is
not connected there yet, so software sees a disabled way through the uncorrected event in the
fault collector's log (source I-cache, syndrome 3, the way in ``LOG_INFO``).

A parity invalidation that meets a maintenance walk accepted in the same cycle is kept and
written after the walk.

Error injection (``ib_err_inject_t``). ``inject_data_i`` flips ``mask[33:0]`` in the codeword of
the 32-bit word at ``addr``: with ``on_write`` in the refill write of its block, else in the
next read of it that hits. ``inject_tag_i`` flips ``mask`` in the tag codeword of the line of
``addr``: in its refill's tag write, or in the next lookup that finds the line. Each pulses its
``done`` once it has acted.

Maintenance
-----------

``maint_req_ready_o`` is high when no walk runs; a whole-cache request also waits while a
refill line is being written into the arrays or waits to be (at most one line per line-fill
buffer, four cycles each), so that no line write is ever cut short by it. ``MAINT_INVAL`` and
``MAINT_FLUSH`` of the whole cache discard every line-fill buffer (its beats are still
absorbed, it never hits and is never written) and walk the sets of the walk record (below),
clearing all ways (one cycle a set: ``Sets`` cycles for a fresh walk); of one address they
discard its buffer and clear every way of the line's set (one
cycle), which may drop other lines of that set too, which is always safe for an instruction
cache. ``MAINT_CLEAN`` has nothing to do: ``done`` follows in the next cycle. ``maint_done_o``
pulses in the cycle after the walk's last set. The same walk runs after reset before the first
request is accepted; ITCM fetches never wait for it.

Walk record (``ib_icache_walk``): a mask ``todo_q`` with one bit per set (256 on ftl, 64 on
channel), "this set must be visited by a resumed walk". A fresh whole-cache walk
(``maint_resume_i`` low at acceptance) sets every bit; the walk after reset is one too. The
walk visits the sets whose bit is set in increasing order (the lowest set bit first) and
clears a set's bit in the cycle its tags are written invalid. A request accepted with
``maint_resume_i`` high visits the sets still in the mask, in the same order, and when the mask
is empty pulses ``done`` in the next cycle without walking; it discards every line-fill
buffer either way. Whenever a refill writes a line block into the arrays (the line-fill
buffer's write, ``wr_valid`` and ``wr_ready`` in ``ib_icache``), the bit of its set is set. No
refill is written while a walk runs (``wr_ready`` is low then) and every accepted whole-cache
walk discards the line-fill buffers. Invariant: a set whose bit is clear holds no valid line.
Hence a resumed walk that completes leaves no line that was read before its acceptance,
exactly as a fresh walk does, whatever ran between the attempts. The next set is chosen from
registers only (the mask without the current set, through ``ib_find_first``, a tree of eight
levels for 256 sets) and registered. By-address requests neither read nor change the mask.

Stopping a whole-cache walk. ``maint_abort_i`` (a level from ``ib_cache_ctrl``'s registers)
stops a whole-cache maintenance walk after the set of the cycle in which it is seen; the walk
then pulses ``maint_stopped_o`` in the next cycle instead of ``maint_done_o``. A walk sees it
only from the cycle after its acceptance, so every attempt clears at least one set; on the
last set of the mask it finishes with ``done``. The mask keeps the sets not yet visited. When
a resume is asked for is ``ib_cache_ctrl``'s rule (``doc/dcache.rst``, "Cache-control
registers"): only ``fence.i`` resumes, while a ``fence.i`` has been abandoned since the last
one that completed. ``IC_CMD`` requests are always fresh, and neither they nor by-address
requests are ever stopped.

fence.i. The load-store unit raises ``fencei_req`` once the store buffer has drained; the
D-cache's ``ib_cache_ctrl`` cleans the D-cache and then sends the invalidate-all. From the
acceptance of that request the I-cache takes one cycle per set of the mask plus one to pulse
``done`` (``Sets`` + 1 for a fresh walk: 257 on ftl, 65 on channel), after which the frontend is
redirected; the first fetch of the new code then misses and is answered one AXI read latency
plus two cycles later (AR register, beat register). An interrupt, NMI or halt does not wait for
the invalidate: it abandons the ``fence.i``, whose walk is then stopped one to three sets later,
and the ``fence.i`` executed again after the handler cleans the D-cache again and resumes the
walk over the sets it had not cleared and those refilled since (``doc/dcache.rst``,
"Cache-control registers", also for the bound on the attempts). The top-level test
``icache_smc`` runs code rewritten by stores after ``fence.i``; ``irq_entry_smc_1`` to ``_3`` do
so across ``fence.i`` attempts abandoned by interrupts whose handlers refill the rewritten line,
rewrite it again or write other lines of Memory between the attempts.

Timing
------

The F2 path runs from the tag and data macros (0.22 ns after the clock) through the 19-bit
tag compare and parity, the way multiplexer and the data parity into the response register;
the frontend takes the response from that register into its response FIFO. The macro pins
(address, enable, write enable, write data) are still driven by the port schedule's
multiplexer from registers and from the incoming request in the same cycle, not from flops
decided a cycle ahead, and the refill write port is not yet registered per way. The PLRU
update is registered (set and way) and written in the next cycle with per-bit enables on the
way's path, so the tag compare no longer reaches the state flops; a lookup in the cycle after
an access to its set may see the state before that access, which only changes the choice of
victim. The allocation decision (miss, free
buffer) loads the AR register and the buffer in the same cycle. The buffers' beat routing is a
decode of RID into at most four buffers. Not yet measured by synthesis (``make synth`` was not
run with the I-cache).

Verification
------------

``dv/tb_icache`` (``make test-icache``, part of ``make test``) is the unit's smoke bench on ftl
and channel: a fetch driver with its own credit count, sequential runs and random jumps over
twice the cache size, random kills, an AXI memory model with random ``ARREADY``, latency and
beat interleaving between IDs, SLVERR and DECERR lines, and an independent memory image that
every response is compared with (data, tag, ``bus_err``). Tests: ``random`` (hits, misses,
conflicts, killed refills, bus errors, a reset under traffic), ``parity`` (data and tag errors
injected on reads and on refill writes, a second error of a refetched line, which takes its
way out of use), ``parity_transient`` (errors on a line that failed before, each after a clean
read: corrected, no way disabled, no ``bus_err``), ``stuck`` (a data entry failing on every
read until all ways but the last are out of use, then the cache runs on with one way, and a
stuck tag on the last way, which stays in use), ``stuck_tag`` (a tag entry failing on every
read: its way out of use), ``prefetch_page`` (demand misses in the last lines of a 4 KiB
page: no line read past its end before the next page is fetched), ``maint`` (the
image rewritten, an invalidate-all, only new data after it, then lines invalidated by
address, which must give new data), ``throughput`` (the figures
above), ``walk_resume`` (eight rounds of random fetches, a fresh invalidate-all stopped by
``maint_abort_i`` after a random number of cycles, refills into sets already cleared and into
sets not yet reached, up to two resumed attempts stopped again with refills between them, and
a last request, resumed or in every fourth round fresh, run to its done with the image
rewritten before it: then every fetch must answer the new image and every line that memory
served since the last completed walk must be read again; after that, a resume following the
completed walk, a resume with nothing to do, which must be done in the next cycle without
clearing a set (also right after reset), and a resume after refills into a few sets. Monitors
of the walk's set and of the arrays' refill writes check each attempt against a model of the
walk record: sets cleared in increasing order, none outside the record, every set of the
record cleared by a walk that completes and none below the set of a stop skipped, no refill
written during a walk, one cycle a set). The top-level tests ``irq_entry_fencei_1`` to ``_3``
abandon ``fence.i`` in its
invalidate and resume it, with every retirement checked by the reference model, and
``irq_entry_smc_1`` to ``_3`` rewrite and refill code in Memory between the attempts. The
assertions at the end of each module check the AR handshake, that every R beat
belongs to an open burst and ``RLAST`` marks its last beat, one buffer per line, one hit way
per set, one array writer a cycle, and that a response answers an outstanding request.

At the top level (``doc/testplan.rst``, "I-cache and fetch path"), programs with code in the
Memory region (section ``.mem_text`` at 0x8000_0000, loaded into the AXI memory agent's image)
run on ftl and channel through the AXI memory agent with random latency, random ready and
reordering by ID, with every retirement checked by the reference model: ``icache_basic``,
``icache_stream``, ``icache_smc``, ``icache_axi_err``, ``icache_parity``, ``icache_hit_ipc``,
``icache_miss``, ``branch_taken_icache``, ``icache_par_transient`` (transient errors on a line
that failed before: no trap), ``icache_stuck_data`` and ``icache_stuck_tag`` (an entry that
fails again before a clean read: its way out of use, one uncorrected event, the program runs
on), ``icache_wp_parity`` (a wrong-path lookup that finds an error, then the correct-path fetch
and a transient error on the line: no trap) (test class ``icache``; the stuck-bit tests arm the
fault collector's read injection again for the same entry, which is what a stuck bit does on
its next read), and ``random_icache_1`` to
``_4`` (constrained-random streams with text at 0x8000_1000, also compared with Spike). Not
run: synthesis and timing.
