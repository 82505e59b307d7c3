Physical memory protection
==========================

The PMP of the RISC-V privileged specification (chapter "Physical Memory Protection"), for
machine and user mode, with ``Cfg.PmpRegions`` regions (16 in ftl, 4 in channel). RTL:
``rtl/csr/ib_csr_pmp.sv`` (the CSRs), ``rtl/pmp/ib_pmp_check.sv`` (one word or block check),
``rtl/pmp/ib_pmp_fetch.sv`` (fetch), ``rtl/pmp/ib_pmp_data.sv`` (memory stage); the checkers
sit in ``ib_core`` around the frontend's fetch ports and beside the load-store unit.

Registers
---------

========= ================ ========================================================================
Address   Name             Implementation
========= ================ ========================================================================
0x3A0-3A3 ``pmpcfg0-3``    one byte per region, regions 4n..4n+3 in ``pmpcfg``\ n; bytes of regions
                           at or above ``PmpRegions`` read 0 and ignore writes (channel: only
                           ``pmpcfg0`` holds regions)
0x3A4-3AF ``pmpcfg4-15``   read 0, writes ignored
0x3B0-3BF ``pmpaddr0-15``  address bits [33:2] of the region, all 32 bits stored; registers at or
                           above ``PmpRegions`` read 0 and ignore writes
0x3C0-3EF ``pmpaddr16-63`` read 0, writes ignored
0x747     ``mseccfg``      reads 0, writes ignored (no enhanced PMP: MML, MMWP and RLB are 0)
0x757     ``mseccfgh``     reads 0, writes ignored
========= ================ ========================================================================

Each ``pmpcfg`` byte: R [0], W [1], X [2], A [4:3] (0 OFF, 1 TOR, 2 NA4, 3 NAPOT), L [7];
bits [6:5] read 0. W is stored as ``W and R``: the reserved combination R = 0, W = 1 reads
back as R = 0, W = 0. Every region resets to OFF and unlocked, ``pmpaddr`` to 0. All PMP
CSRs are machine-mode CSRs: any U-mode access is an illegal instruction.

Granularity
-----------

G = 0: regions are multiples of 4 bytes, and NA4 is available. Reading ``pmpaddr`` returns the
value as written in every mode (no bits read as ones or zeros for a coarser grain). Because
every region boundary is word aligned and every access the core checks lies in one aligned
32-bit word (data accesses are aligned or fault as misaligned before the check matters; a
fetch is checked word by word), a word lies wholly inside or wholly outside each region, and
the rule that an access must lie wholly in one region holds without a partial-match check.
The exception is a cache-block operation (``cbo.clean``, ``cbo.flush``, ``cbo.inval``), which
acts on the whole 32-byte block of its address: it is checked as a block (below), with the
partial-match rule.

Matching and permissions
------------------------

For the word address ``a`` (address bits [33:2], bits [33:32] zero):

* OFF: no match.
* TOR: ``pmpaddr[i-1] <= a < pmpaddr[i]`` (0 for region 0); nothing matches when
  ``pmpaddr[i-1] >= pmpaddr[i]``.
* NA4: ``a == pmpaddr[i]``.
* NAPOT: ``a`` equals ``pmpaddr[i]`` in every bit above its trailing ones and the zero after
  them (an 8-byte region for ``...0``, 16 bytes for ``...01``, and so on).

The lowest-numbered matching region decides. The access is allowed when the region's bits
hold every permission the access needs, or, in M-mode, when the region is not locked. With no
matching region an M-mode access is allowed and a U-mode access is denied. Permissions needed:
fetch X; load and LR R; store and SC W; AMO R and W (denied AMOs report a store access fault).
Fences need none.

Cache-block operations (``ib_pmp_data``'s ``block_i``, given by the load-store unit with the
request): the access is the 32-byte block that holds the address, words ``b`` to ``b + 7``
with ``b`` = ``a`` with its three low bits cleared. A region matches the block when it holds
any of its words: TOR when ``pmpaddr[i-1] < b + 8`` and ``b < pmpaddr[i]``; NA4 when
``pmpaddr[i]`` lies in the block; NAPOT when the region and the block overlap (for a region of
8 or 16 bytes: the region lies in the block). The lowest-numbered matching region decides, and
it must hold all eight words (TOR: ``pmpaddr[i-1] <= b`` and ``b + 8 <= pmpaddr[i]``; NAPOT:
a region of at least 32 bytes; NA4 never), else the operation is denied whatever the
region's bits: a region that covers part of a block never lets an operation reach the rest
of it. The block needs R or W (Zicbom: an operation is allowed where a load or a store is),
M-mode ignores unlocked regions as for any access, and with no matching region M-mode is
allowed and U-mode denied. A denied operation is a store/AMO access fault (cause 7,
``mtval`` = the address), raised by the load-store unit without touching the cache.

Lock: a locked region (L = 1) applies to M-mode as to U-mode, and writes to its ``pmpcfg``
byte and its ``pmpaddr`` are ignored until reset; a locked TOR region also makes the
``pmpaddr`` below it ignore writes. There is no other way to clear L.

Privilege of a check
--------------------

* Fetch: the current privilege. Every privilege change (trap entry, ``mret``) redirects fetch,
  so a fetch is never checked at the privilege of an older instruction.
* Data: the effective data privilege, ``mstatus.MPP`` while ``mstatus.MPRV`` is set, else the
  current privilege (``data_machine`` from ``ib_csr``). ``mret``, ``mnret`` and a resume from
  debug mode clear MPRV when they return to U. MPRV does not apply while ``mnstatus.NMIE`` is
  0 (Smrnmi) or in debug mode (``dcsr.mprven`` is 0). The same privilege goes to the
  load-store unit as ``lsu_user_i`` (for the system-register bus and the D-cache).

CSR writes take effect for the next instruction: a PMP CSR write is a serializing CSR
instruction (nothing younger is in execute or memory when it retires), and its retirement
redirects the frontend to the next instruction (``REDIRECT_FENCE_I``, as ``fence.i`` does),
so instructions fetched under the old regions are discarded.

Fetch check
-----------

``ib_pmp_fetch`` checks both 32-bit words of every 8-byte fetch block for X in the cycle the
block is requested, from the frontend's registered fetch address (the same on the ITCM and
I-cache ports), and registers the two results. A denied word is reported to the frontend like
an uncorrectable error of that word: its bit of the response's ``ecc_err`` is set. The
frontend then marks the halfwords of the word as faulting, and an instruction that uses one of
them (it starts in a denied word, or it is a 32-bit instruction whose upper half lies in one)
takes an instruction access fault (cause 1) only when it reaches writeback; ``mtval`` is the
address of the faulting halfword (the instruction's PC, or PC + 2 for the upper half). A
wrong-path or prefetched block in a denied region never traps.

* ITCM: the response comes exactly one cycle after the grant; the registered check of the
  granted block is ORed into that response.
* I-cache: responses come in order at any latency. The checks of accepted requests wait in a
  FIFO as deep as the frontend's outstanding-fetch queue (3), popped by each response and
  flushed by ``icache_kill`` (which drops every accepted request, including one accepted in
  the kill cycle). An assertion checks that the FIFO never overflows and that a response
  always finds its check.

Timing: the fetch address is a flop; the path is one 32-bit magnitude compare per region (the
compare of region *i* is also the TOR lower bound of region *i* + 1), the lowest-match select
over 16 regions and the permission bits, into a flop. The response path gains one OR per
word, beside the SECDED decode of the ITCM.

Memory-stage check
------------------

``ib_pmp_data`` captures the memory-slot request as it moves from execute to memory (the
backend moves it only into a free memory stage) and checks its word address and kind in every
cycle the operation is in memory; the result is ``pmp_deny_i`` of ``ib_lsu``. The address
comes from a register, so the check does not lengthen execute (where the address is formed).
In the load-store unit a denied operation:

* load, LR: answers a load access fault (cause 5, ``mtval`` = the address) with its normal
  response (a TCM read already started from execute is not undone: it has no side effect);
* store: enters no store-buffer entry and answers a store access fault (cause 7);
* SC, AMO: performs no write and answers a store access fault;
* peripheral access: never reaches the port.

The check's result arrives late in the cycle (one 32-bit compare per region and the
lowest-match priority over all regions), so in the load-store unit it reaches only the
response's exception fields, register inputs and the enables of the accesses it stops, never
the response valid: the backend's memory-stage hold and pipeline advance do not wait for it.
An operation whose answer is due in the cycle anyway (a TCM load's word, a store entering the
store buffer, a D-cache load's response) answers the fault in that cycle; one that waits in
memory (peripheral, system-register, device, D-cache, SC, AMO, or a store facing a full store
buffer) has every start of the cycle gated and answers the fault from registers in the next
cycle, starting nothing then either; a D-cache load that still owes its response has it
dropped in that next cycle (``doc/lsu.rst``, *PMP denial*, with the cycle count of each case).
A denied access therefore makes no access, reports ``mtval`` = the address, and keeps the
precise-trap order of both slots (the older instruction of a pair retires or traps first, as
for any memory-stage exception). A misaligned access keeps its address-misaligned exception
(higher priority).

What was run
------------

``make lint`` and ``make elab`` on both configurations; the top-level tests of ``make test``;
the directed programs ``pmp_machine`` (M-mode: WARL read-back, unlocked regions without
effect, locked NA4, NAPOT and TOR regions, fetch faults at a region boundary) and
``pmp_user`` (U-mode: TOR and NA4 priority, denied loads, stores, AMOs and fetches, MPRV,
``mcounteren``, CSR access, ``mstatus.TW``) on both configurations, compared with Spike's
commit log (Spike's PMP with 16 regions and granularity 4 bytes; the programs use regions 0-3
only); the reference model, which now has the PMP, checks every retirement of both. Since
then, on both configurations under the model: ``pmp_csr`` (every pmpcfg and pmpaddr field's
write and read-back, locking), ``pmp_random_1`` and ``pmp_random_2`` (random region sets and
random accesses and fetches from U-mode, M-mode with MPRV and M-mode, a locked last round),
``pmp_trap_slots`` (PMP faults in each retire slot) and ``user_tasks`` (a U-mode task
switcher under per-task regions), all but ``user_tasks`` also against Spike's commit log
(``doc/testplan.rst``). ``pmp_user_mem`` runs U-mode fetches from Memory through the I-cache
(a denied page on a miss and on a hit, a 32-bit instruction straddling into it) and
``pmp_user_local`` U-mode accesses to the core-local window and to the peripheral port under
the PMP. ``make synth`` (ftl) was run once with the checkers in place: it misses the slow
corner by 55 ps on the execute-to-DTCM load request path (``doc/known-issues.rst``); no
failing path starts or ends in a PMP checker, but the fix of that miss is not done, so the
checkers' own margin is not known.

With the memory-stage denial off the load-store unit's response valid (*Memory-stage check*
above), ``make lint``, ``make elab``, every PMP and trigger test named above and in
``doc/lsu.rst`` (*What was run*) on both configurations and ``make bench`` were run, passing;
``make synth`` was not run on it, so the path from the region registers through the data
check is not timed (``doc/known-issues.rst``).
