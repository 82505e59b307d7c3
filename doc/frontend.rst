Frontend (ib_frontend): microarchitecture
=========================================

The frontend fetches 8-byte blocks from the ITCM (or, outside ITCM, from the I-cache port),
predicts every block in the first fetch stage, realigns compressed and 32-bit instructions
across block boundaries, expands compressed instructions and delivers up to two instructions
a cycle to decode through a six-entry instruction queue. Its interfaces are
``ib_fetch_req_t``/``ib_fetch_rsp_t`` (ITCM), ``ib_ic_req_t``/``ib_ic_rsp_t`` (I-cache),
``ib_fe_instr_t``, ``ib_redirect_t`` and
``ib_bp_update_t`` of ``doc/architecture.rst`` ("Interfaces between units"); the pipeline
stages F1, F2 and IQ are those of its pipeline table. The reference document *VSRV1 and VSRV2
RISC-V Cores: Architecture, Design and Implementation* describes a core without branch
prediction or compressed-instruction realignment; everything on this page is this design's
own.

Files (``rtl/frontend/frontend.f``):

===================== ========================================================================
File                  Contents
===================== ========================================================================
ib_frontend_pkg.sv    fetch-block summary, realignment-buffer halfword, BTB kinds, widths
ib_frontend.sv        top: F1, F2, realignment, expansion and queue wired together
ib_fetch_pc.sv        F1 fetch PC, next-PC multiplexer, fetch requests, outstanding-fetch
                      queue, reserved buffer space
ib_bpu.sv             F1 prediction of one block: BTB, gshare and return stack lookup,
                      first-taken slot, speculative history and return stack, repair, training
ib_btb.sv             set-associative BTB: tags, slots, kinds in flops, targets in one
                      ``ib_ram_1r1w`` per way, tree pseudo-LRU replacement
ib_gshare.sv          gshare table of 2-bit counters in two ``ib_ram_1r1w`` (lookup and
                      training copies), read as rows of four; initialization walk
ib_ras.sv             return-address stack (circular; restore of pointer and top entry)
ib_realign.sv         eight-halfword realignment buffer, assembly of the two oldest
                      instructions, room decision for F1, length refetch
ib_rvc_expand.sv      RV32C to 32-bit expansion, reserved-encoding detection
ib_iq.sv              instruction queue with bypass to decode
===================== ========================================================================

Configuration
-------------

============================ ========== ========== ==========================================
Field of ``ib_cfg_t``        ftl        channel    Use
============================ ========== ========== ==========================================
``GshareEntries``            1024       64         counters; history length log2 of it (10, 6)
``BtbEntries`` / ``BtbWays`` 64 / 4     8 / 2      16 sets of 4 ways; 4 sets of 2 ways
``RasDepth``                 4          2          return-stack entries
``RealignHalfwords``         8          8          must be 8 (checked at elaboration)
``IqDepth``                  6          6          2..7 (checked at elaboration)
============================ ========== ========== ==========================================

``ib_btb``, ``ib_gshare``, ``ib_ras``, ``ib_bpu``, ``ib_frontend``, ``ib_realign`` and
``ib_iq`` stop elaboration with a message naming the field when a size is out of range. The
outstanding-fetch queue holds six blocks (``FetchQueueDepth`` in ``ib_frontend_pkg``).

Pipeline
--------

::

     cycle      F1 (ib_fetch_pc, ib_bpu)      F2 (ib_realign write)     IQ (read, expand, queue)
     t          block A: request, predict
     t+1        block B = prediction of A     A's data appended
     t+2        block C                       B's data appended         A's two oldest
                                                                        instructions to decode

F1: fetch PC and prediction
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The fetch PC ``pc_q`` is a halfword address held in a flop. Its block (address bits [31:3]) is
the fetch request, taken straight from the flop: the request address never waits for the
prediction. In the same cycle ``ib_bpu`` looks the block up:

* the BTB set of the block (index = PC bits [3 +: log2(sets)]), a full-tag compare
  per way and a slot compare per way, giving per halfword slot a hit, the entry's length,
  kind (branch, jump, call, return, coroutine swap) and target;
* the gshare row of the block: counter index = PC[log2(GshareEntries):1] XOR history, held as
  rows of four so that one row (row = block bits XOR history[H-1:2], column = slot XOR
  history[1:0]) gives the direction bits of all four slots;
* the return-stack top.

The BTB set and the gshare row are not decoded from ``pc_q`` in F1. At the end of every cycle
the set and row of the next cycle's block and history are formed: the BTB loads its one-hot
set register (16 bits in ftl, 4 in channel, for the flops of tags, slots, lengths and kinds)
and gives the set as read address to its target RAMs; the gshare gives the RAM word of the row
(four rows a word) as read address to its lookup RAM and loads a one-hot register of the row
within the word (4 bits) and the column order ("Predictor tables", below). There
are two candidates: the block advances (it is sent and nothing redirects fetch: the
predictor's next PC and the speculatively updated history) or it does not (the held,
redirect, refetch or boot PC and the held, repaired or restored history). The send decision
(registers and ``fetch_enable_i``; the redirect is the late input) selects between the two
decoded BTB sets in the last level, and between the two gshare row indices just before the
read address and the small row decoder. The read in F1 is then the RAMs' read data and an
AND-OR of flops by the registers, without an index decoder or a fanout tree from ``pc_q``. A
repair always comes with a redirect or a refetch, so a block that advances never meets a repair
(``a_advance_is_fire``). The registers reset to entry 0, the set and row of the
reset PC and history; ``a_set_sel_matches`` and ``a_row_sel_matches`` check in every cycle that
they name the block and history being looked up.

A slot at or after the fetch PC's slot predicts taken when the BTB hits there and the entry
is a jump, call, return or coroutine swap, or a branch whose counter is 2 or 3. The first such
slot ends the block (``last_slot``, the slot after it for a 32-bit entry); its target is the BTB
target, or the return-stack top for a return or a coroutine swap. A taken 32-bit transfer that
starts in slot 3 spans into the next block: that block is fetched next for its slot 0 only,
then the target. The next-PC
multiplexer, highest priority first: start (``boot_addr_i``), backend redirect, frontend
refetch, then for a block sent (``fetch_fire``) the predictor's next PC (the target of the
first taken slot, or the next sequential block), else the held PC. The target is an AND-OR of
the per-slot targets by the one-hot first taken slot (the return-stack top replaces the BTB
target per slot, beside the direction lookup), and the send decision selects between the
predictor's PC and all other cases in the last level.

When a block is sent and nothing redirects fetch in that cycle, the history shifts in one bit
if a BTB-hit conditional branch lay in the used slots (1 when the block ends with a taken
branch), a predicted call pushes its return address, a predicted return pops and a predicted
coroutine swap (below) pops and pushes, which replaces the top entry. The block carries the
history, the return-stack pointer and the return-stack top entry from before this update as
its checkpoint (``ib_bp_meta_t.ghr``, ``ras_ptr``, ``ras_top``), and per slot whether a
BTB-hit conditional branch lies in an earlier used slot of the block (``cond_before``); every
instruction of the block carries them to execute (``doc/architecture.rst``, "Interfaces
between units"; the RAS pointer is 4 bits there, the top entry 31).

Return-stack hints. The kind of a ``jal``/``jalr`` follows the table of return-address hints
of the RISC-V unprivileged specification ("Unconditional Jumps"), with x1 and x5 as link
registers: rd a link register and rs1 not (or ``jal``): call, push; rs1 a link register and
rd not: return, pop; both link registers and equal: call, push; both link registers and
different: coroutine swap (``CFI_COROUTINE``, BTB kind ``BTB_COROUTINE``), pop, then push.
The decoder sets the kind; the BTB stores it in three bits.

Fetch port and outstanding-fetch queue
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

F1 sends its block (and the predictor advances) when the outstanding-fetch queue has a free
entry, an ITCM block has room in the realignment buffer when it arrives (below), and no earlier
block waits for its grant: registered conditions only, so the port's ready (the ITCM bank
grant, which depends on the execute stage's data request of the same cycle) never reaches the
PC, history, return-stack or BTB and gshare select registers. A block the port does not grant
in the cycle it is sent goes into a replay register and is requested again in the following
cycles, unchanged, while F1 holds the next block; a grant costs the same cycles as before
(the next block is requested in the cycle after the grant). A granted block enters the queue;
a redirect or refetch drops the replay register with the queue. The ITCM
answers exactly one cycle after the grant; the I-cache port answers in order with any latency.
Requests go to one port at a time: a block for the other port waits until the queue is empty,
so responses return in request order. The queue (``ib_fifo``, six entries) holds each sent
block's prediction summary (``ib_fetch_block_t``: block, first and last slot, taken mark,
target, BTB hits, checkpoint, port) until its data is written into the realignment buffer.

I-cache responses go into a response FIFO (``ib_fifo``, fall-through, six entries, one per
queue entry) in front of the realignment buffer. The queue entries are the port's credits: a
block is requested only with a free entry, and the entry is freed only when the block's data
leaves the FIFO, so the FIFO never overflows and the responses need no ready. The head block is
written into the realignment buffer when it fits after that cycle's consumption (the buffer's
``wr_fits_o``); an empty FIFO passes a fitting response through in its cycle, so a hit is
written in the cycle after its request, as an ITCM block. I-cache blocks reserve no buffer
space: the blocks outstanding are bounded by the six credits, not by the eight halfwords of the
buffer, and the fetch rate stays at one block a cycle for any latency up to about five cycles
(``frontend_icache_rate1`` and ``frontend_icache_rate4`` measure an IPC of 2.000 at latencies 1
and 4 with decode always ready; the same tests on the frontend without the FIFO, with buffer
space reserved per outstanding I-cache block and a queue of three, measured 1.715 and 0.828).

A redirect or refetch empties the queue, the replay register and the response FIFO; an ITCM
response arriving with an empty queue is dropped, and ``icache_kill_o`` tells the I-cache to
drop every request it accepted up to and including that cycle. I-cache requests carry a
two-bit tag that the frontend advances on every redirect and refetch, and the fetch
privilege (``user``, from the backend); a response counts only when its tag is the current
one, so a stale answer after a redirect is never taken as the new path's block.

F2: SECDED check and realignment buffer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ITCM controller corrects single-bit errors in its read path (``doc/tcm.rst``), writes the
corrected word back and reports the event itself; the frontend receives corrected data and a
double-bit-error flag per 32-bit word (``ecc_err``), or ``bus_err`` for the whole block from
the I-cache port. ``ib_fetch_pc`` turns them into one fault bit per halfword slot. The used
slots of the response (first to last) are appended to the realignment buffer behind the
halfwords that remain after this cycle's consumption.

The buffer is a shift register of eight halfwords, oldest at position 0. Each halfword keeps
its data, address, BTB hit, target and checkpoint, and a control part: starts a 32-bit
instruction (bits [1:0] = 11), ends a predicted-taken block, fault. Instruction 0 starts at
position 0, instruction 1 right after it; each is complete when all its halfwords are present,
the second half of a 32-bit instruction possibly from the next block. A faulting first
halfword is taken as a 16-bit instruction, so that the fault reaches decode without waiting
for a second halfword that may never come.

Room. A block offered in cycle *t* arrives in *t+1* at the earliest. F1 sends it only if the
occupancy, plus the halfwords of every outstanding block, plus the offered block's halfwords,
minus the halfwords certain to leave in the next cycle, fit into eight. The decision is
evaluated for each of the six possible consumptions of this cycle from registers only and the
one that occurs is selected at the end, because it feeds the fetch request valid.

Length refetch. A 32-bit instruction whose first halfword ends a predicted-taken block (the
BTB entry has the wrong length) is never delivered. When it reaches position 0 it raises a
refetch: the buffer and the outstanding-fetch queue are flushed, the history and return-stack
pointer are restored from the halfword's checkpoint and fetch restarts at its address with
prediction off for the next block sent.

Fetch faults and ECC
~~~~~~~~~~~~~~~~~~~~

* A single-bit error is corrected in the ITCM read path; the instruction is delivered without
  fault and the ITCM reports the corrected event once (``err_event_o[0]``, fetch source).
* A double-bit error marks the halfwords of its word as faulting. An instruction with a
  faulting halfword is delivered with ``fault = FE_FAULT_ACCESS`` and ``fault_tval`` = the
  address of its first faulting halfword (the second half of a 32-bit instruction when only
  that half faults). Decode turns it into an exception (cause 1, instruction access fault)
  that claims no register and no unit; it issues alone and the trap is taken only when it
  reaches writeback.
* A wrong-path fetch never traps: its instructions, faulting or not, are flushed by the older
  mispredict or trap before they reach writeback, and the halfwords of a block after its
  predicted-taken slot or before the fetch PC's slot are never written into the buffer.
* The frontend reports no error event of its own: the ITCM controller reports every error it
  reads, once per read, whatever becomes of the data (``doc/tcm.rst``, "Error events"). A
  block is read once per grant; a request not granted is held and not read. A block read again
  (a loop, a refetch, a redirect back to it) is a new read and a double-bit error in it is
  reported again, as the TCM page states.
* Outside ITCM the I-cache (``doc/icache.rst``) answers ``bus_err`` per 32-bit word: for a
  fetch outside the Memory region, for a refill that ended in SLVERR or DECERR, and for a parity
  error that came back after a refetch. The halfwords of such a word fault as above; the I-cache
  reports its own error events, and a wrong-path fetch there does not trap.

Expansion and instruction queue
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both assembled instructions go through ``ib_rvc_expand`` (the C extension of the RISC-V
unprivileged specification for RV32 without F or D; reserved encodings set ``rvc_illegal``).
The instruction queue takes all instructions that fit (the buffer pushes only as many as the
queue has free entries). The two decode slots show the oldest queue entries followed by the
arrivals of this cycle, so an empty queue is bypassed: an instruction reaches decode in the
cycle it is assembled. ``fe_valid_o`` depends on registers and the push count only, never on
``de_ready_i``; slot 1 is not offered after a predicted-taken instruction in slot 0.

Repair
------

Every backend redirect carries the predictor state of the correct path
(``ib_redirect_t.ck``, an ``ib_bp_ck_t``: history, return-stack pointer, top entry and a
valid bit for it). In the redirect cycle the frontend loads the history, loads the pointer and,
when the valid bit is set, makes the top entry the stack entry at that pointer (written in the
next cycle, read from its register until then); it predicts nothing else in that cycle. Writing
the top entry undoes a wrong-path pop followed by
a push, which overwrites the entry that was the top at the checkpoint. Entries below the top
are not restored: a wrong path with two pops and a push still overwrites one of them.

The backend forms the state with ``ib_if_pkg::bp_ck_after`` from the checkpoint an
instruction carried and its own effect:

* history: a conditional branch shifts its resolved direction into the block's history;
  another instruction with ``cond_before`` shifts in the 0 that the block's prediction
  shifted in for the earlier branch of its block (a mispredicted jump behind a not-taken
  branch of its block keeps that branch's bit); otherwise the block's history is unchanged;
* return stack: a call advances the pointer and its link address (pc + 2 or 4) is the new top;
  a return moves the pointer back, and the new top (the entry below) is not written (valid
  bit 0); a coroutine swap keeps the pointer and its link address replaces the top; any other
  instruction keeps pointer and top.

Sources, in priority order (``ib_backend``):

======================= =================================== ===================================
Redirect                Cause                               Checkpoint
======================= =================================== ===================================
``REDIRECT_TRAP``,      trap entry, interrupt, NMI,         state after the youngest
``REDIRECT_FENCE_I``    ``mret``, ``fence.i``, debug entry  instruction that retired: the state
                        and resume, PMP write (writeback)   before the oldest flushed one
                                                            (``commit_ck_q``, updated at every
                                                            retirement)
``REDIRECT_MISPREDICT`` mispredict in execute               state after the mispredicted
                                                            instruction
``REDIRECT_DECODE``     direct jump that missed the BTB     state after the jump
                        (decode, below)
======================= =================================== ===================================

Each instruction's state after it travels with it to writeback (``ib_pipe_slot_t.bp_after``),
where ``commit_ck_q`` takes the one of the youngest instruction retiring in the cycle. A
redirect from writeback with nothing retired since the last one (an interrupt into an empty
writeback) restores the state after the last retired instruction. A frontend length refetch
restores the refetched halfword's block state (with the ``cond_before`` bit applied) in the
same way.

Decode redirect
---------------

A ``jal``, ``c.j`` or ``c.jal`` that reaches decode not predicted taken (the BTB did not hold
it) redirects the frontend from the decode register (``ib_decode_stage``) in its first cycle
there: target pc + imm (the decode stage's own adder from the register), checkpoint after the
jump (a call pushes its link address). Decode drops the instructions behind it (taken from the
queue in the cycle it entered or in the redirect cycle: the redirect flushes the queue) and
shows the jump to issue as predicted taken to that target, so execute confirms it and trains
the BTB as before. A mispredict in execute or a writeback redirect of the same cycle has
priority; both flush decode. Execute still resolves every other missed transfer (a jump whose
BTB entry holds the wrong target, ``jalr``, branches).

Cost of a BTB-missed direct jump, from its retirement to its target's (the cycles without a
retirement), measured with ``jump_decode`` (ftl; ``make run PROG=jump_decode
TB_PLUSARGS="+bench=branch_taken_predicted_bubbles +bench_pc=<jump>"``, every one of its six
jumps: ``jal``, ``c.j``, ``jal ra``, ``c.jal``): 4 bubbles before this redirect (resolved in
execute), 3 with it; the whole program ran 2,607 cycles before and 2,216 with it. The redirect
cannot come earlier without the decoder and a 32-bit add on the path from the instruction queue
into the fetch PC: the jump enters the decode register in cycle *D*, redirects in *D*, and its
target's first instruction is offered to decode in *D+3*, one cycle sooner than from execute.
``jump_decode`` requires at most 3 bubbles for each of its jumps (``pred_decode_*``).

Redirect timing
---------------

A backend redirect in cycle *T*:

========= ==============================================================================
Cycle     Frontend
========= ==============================================================================
T         flush the outstanding-fetch queue, the realignment buffer and the queue; raise
          ``icache_kill_o``; load the history and the return stack from the redirect's
          checkpoint (Repair); the next PC is the redirect PC
T+1       F1: the new block is requested and predicted with the repaired history
T+2       F2: its data is appended to the realignment buffer (decode sees nothing in T+1
          and T+2; ``a_redirect_empties`` checks it)
T+3       the first instruction is offered to decode and taken (decode register)
T+4       issue
T+5       execute
========= ==============================================================================

A mispredict resolved in execute in cycle *T* therefore costs four cycles (T+1 to T+4) before
the correct path's first instruction enters execute in T+5: the specification's limit of four
cycles. When the new PC is slot 3 of a block and the instruction there is 32 bits, its second
half comes with the next block and every step after F2 is one cycle later.

A predicted-taken transfer costs no bubble in F1: the target block is requested in the cycle
after the block that holds the transfer. Fewer halfwords arrive in that cycle when the
transfer ends early in its block or the target lies late in its block; the instruction queue
absorbs this when it holds instructions. A taken 32-bit transfer in slot 3 needs one extra
fetch cycle for its second half.

Training uses the update registered for one cycle: an update from execute in *T* writes the
counter and the BTB entry at the end of *T+1*; a lookup in *T+2* sees it. A redirect in *T*
fetches in *T+1* without that update. The update (``bp_update_i``) reaches only registers in
the frontend (the training register and the removal register); the repair comes from the
redirect's checkpoint, so the late mispredict flag of execute feeds no history or return-stack
logic through the update.
The gshare reads the word of the update's counter at
the end of *T* ("Predictor tables").

Predictor tables
----------------

Both tables are held in ``ib_ram_1r1w`` (``doc/common.rst``, "RAM macros") with
``FlopMaxBits`` = 256; with ``IB_ASAP7`` (synthesis):

============== ================================= ================================ ==========
RAM            words x bits                      ftl                              channel
============== ================================= ================================ ==========
gshare lookup  ``GshareEntries`` / 16 x 32       64 x 32: 2 fakeregfile_32x46     4 x 32,
                                                 (by depth, 14 bits unused)       flops
gshare         same, same contents               2 fakeregfile_32x46              flops
training
BTB target,    sets x 31 (halfword address)      16 x 31: 1 fakeregfile_32x46     4 x 31,
one per way                                      (16 of 32 words, 31 of 46 bits)  flops
============== ================================= ================================ ==========

ftl thus has eight fakeregfile_32x46 (659 um2). The BTB's valid bits, tags, slots, lengths,
kinds and pseudo-LRU bits stay in flops: the tag and slot compares of the lookup, of training
and of removals need every way of a set at once, and ``fence.i`` clears every valid bit in one
cycle as before. A target is used only with a valid bit set by the training that wrote it,
so the target RAMs need no initialization.

Gshare word. A RAM word holds four rows (two below 32 entries) of four counters: the counter of
row *r* of the word and column *c* is at bits [2(4r+c)+1 : 2(4r+c)]. The word address is the
row index without its two low bits, that is (PC[log2(GshareEntries):1] XOR history) bits
[H-1:4]; the row within the word is bits [3:2], the column bits [1:0].

Order of a training. The RAMs have no write mask in use (``doc/common.rst``): changing one
counter writes its whole word, so training reads the word first. The lookup RAM's read port
is busy every cycle, so the gshare keeps a second RAM with the same contents for the training
reads (both are written with every word):

* *T*: the update from execute (``bp_update_i``, a conditional branch) gives the training RAM
  its read address, the word of PC XOR the update's history;
* *T+1*: the update registered in ``ib_bpu`` selects the counter in that word, which counts up
  (taken) or down (not taken), saturating; the word is written into both RAMs at the end of
  *T+1*.

A BTB training writes a target only for a taken transfer (an allocation, or a hit that was
taken), into the RAM of its way at the end of *T+1*, with the entry's flops; a hit that was not
taken keeps its target, so the BTB reads nothing for training.

Hazards. A read and a write of one word at one clock edge return the old word. Each table
keeps the last word (gshare) or target (BTB) it wrote in a register, and sets a flag at that
edge when a read address equals the write address (both lookup candidates are compared before
the late select); the flag makes the data of that read come from the register:

* a lookup of a row (or BTB set) being trained: the lookup read at the end of *T+1*, at the
  same edge as the write, takes the new word from the register; a lookup in *T+2* thus sees the
  training, as the flops did, and a lookup in *T+1* the old counter;
* two trainings of one word (one row, or two rows of one word) in consecutive cycles: the
  second one's training read at the end of *T+1* meets the first one's write, takes the
  written word from the register and modifies it, so both counter changes apply in order. A
  read two or more edges after a write finds the word in the RAM, so consecutive cycles are
  the only case;
* the walk uses the same write port and register, so a training whose word was read at the
  edge of the walk's last write sees the walk's word.

Initialization walk. No counter has a reset. After reset the gshare writes one word a cycle,
words 0 to ``GshareEntries`` / 16 - 1, with every counter 1 (weakly not taken): the walk takes
``GshareEntries`` / 16 cycles from the reset's release (64 in ftl, 4 in channel;
``GshareEntries`` / 8 below 32 entries). While it runs (``init_busy_o``) the BPU predicts
nothing: no BTB hit is a candidate, so no slot is predicted taken, the history does not shift
and the return stack does not move; the gshare drops its training (the walk writes every word
anyway), and the BTB trains as usual (its valid bits reset). The first lookup that predicts is
in the cycle after the walk's last write. ``a_walk_once`` checks that the walk does not
restart. This is a change of the specification: the reference predictor of the frontend bench
expects no taken prediction for an instruction delivered before the walk's end and checks
trained sites from ``TrainDelay`` cycles after it.

Cells and figures. Yosys alone on the frontend (ftl), generic cells of ``synth``:
``yosys -p "read_liberty -lib <the three fakeregfile Liberty files>; read_slang -DIB_ASAP7
--ignore-assertions --top ib_frontend -f rtl/ftl.f; synth -top ib_frontend -flatten; stat"``
(the Liberty files only declare the macros; the run before the change needs none):

=============================== ======================== ================================
                                tables in flops (before) tables in ``ib_ram_1r1w`` (after)
=============================== ======================== ================================
cells (without the macros)      52,058                   32,407
flip-flops among them           9,252                    5,270
macros                          none                     8 fakeregfile_32x46 (659 um2)
=============================== ======================== ================================

The 2,048 counter flops with their resets and write multiplexers, the 64 target fields and the
AND-OR trees that read them are gone; what remains of the tables in flops is the BTB's tags,
slots, lengths, kinds and valid bits and the registers of the last word and target written.
The RAMs are instantiated without read-data hold (``HoldData`` = 0, ``doc/common.rst``): the
lookups read every cycle and a training uses its word only in the cycle after its read.
``make bench`` (ftl), before and after:
``ftl_ipc`` 1.314 and 1.314, ``branch_taken_predicted_bubbles`` 0 and 0,
``branch_mispredict_cycles`` 4 and 4. In the complex a program fetched from ITCM
starts after the ITCM initializer (8,192 cycles in ftl, 1,024 in channel, ``doc/tcm.rst``),
long after the walk; a program started from Memory at once after reset can meet it.

BTB replacement
---------------

Training (every resolved control transfer, one a cycle) looks up the set of the update's PC.
A hit (same tag and slot) rewrites length and kind, and the target when the transfer was
taken. A miss allocates only for a taken transfer: the first invalid way of the set, else the
way named by the set's tree pseudo-LRU (``Ways - 1`` bits per set; each node bit points to the
half holding the next victim). A training hit or allocation makes its way the most recently
used one; lookups do not change the LRU state. Training never holds two entries for one slot
of one block (``a_slot_hit_onehot``). ``fence.i`` invalidates every entry.

Training lags its lookup by the pipeline (about six cycles from F1 to the registered update
after execute). In a loop of ``BtbWays`` + 1 jumps in one set that fetches one jump a cycle, a
jump is evicted after its lookup and allocated again by its own training before its next
lookup, so the set holds, at each lookup, the last ``BtbWays`` jumps trained, which are the
next ones looked up: every jump is predicted (ftl: five in a set of four ways; channel: three
in two). At ``BtbWays`` + 2 none is (each costs the decode redirect). This was traced on the
set's ways, LRU bits and training order in a run of such a loop (a variant of ``predictor``
with five jumps on ftl, not in the suite); the tree pseudo-LRU replaces as described above, and
``ib_btb`` alone in a scratch harness (not in the suite), trained right after each lookup,
evicted every entry of such a loop.

An entry whose instruction is no longer a control transfer (code rewritten without
``fence.i``) is removed once it has done harm: the mispredict of an instruction that is no
control transfer (its ``bp_update`` has kind ``CFI_NONE``), and a length refetch, remove the
entry of that slot and a 32-bit entry of the slot before it in the same block, in the cycle
after the update or the refetch (one removal a cycle; one that loses to the other recurs
when its entry is used again). Compiled code reached only at instruction boundaries never
creates such an entry. In ``frontend_rewrite`` (ftl) the removal brought the refetches from
407 to 255 and the mispredicts from 1,925 to 1,811.

Timing budget at 425 MHz
------------------------

The clock period is 2.353 ns at the ASAP7 slow corner (SS, 0.63 V, 100 C).

* F1, prediction loop: BTB set select register -> way AND-OR, tag and slot compare, per-slot
  hit; beside it the BTB target RAMs' and the gshare lookup RAM's read data through the
  register bypass multiplexer and the gshare row AND-OR by its select register; per-slot
  taken, one-hot first taken slot, target AND-OR, next-PC multiplexer -> ``pc_q``, the
  history, the return stack, the fetch-queue input and, through the set and row decoders,
  the select registers and the RAMs' read addresses. Logic: one 4-way tag compare, two AND-OR
  trees, the slot priority, the PC multiplexer and the small decoders.
* F1, request valid: realignment-buffer room (occupancy, reservations, six consumption cases)
  -> fetch request valid (to the ITCM arbiter). Logic: two small adds and a compare per case.
* F2: ITCM response (after the SECDED decode inside the ITCM) -> fault bits, halfword packing,
  buffer write multiplexer -> buffer. Logic: a few cells after the TCM's read path.
* IQ: buffer -> length of instruction 0, position of instruction 1, expansion, queue bypass
  multiplexer -> ``fe_instr_o``; decode follows in the backend in the same cycle.

Backend to frontend. The redirect enters F1 late (a mispredict's valid comes from the branch
compare on forwarded operands in execute, ``doc/backend.rst``, "Redirects"). Its address and
checkpoint are ready earlier: the target and link address come from issue and execute only
selects between them, and the slot that resolves selects address and checkpoint from
registered state. In the frontend the redirect's valid selects, near the end of each path, the
next PC (then the BTB set and gshare row decoders of the next cycle), the history, the
return-stack pointer and top entry, and it flushes the queues. The restored top entry loads
one register (``ib_ras``: the entry is written in the next cycle and read from that register
meanwhile) instead of the write enables of every stack entry, and the BTB flush of a
``fence.i`` takes the redirect's ``bp_flush`` bit alone (set only on a writeback redirect,
``a_fence_redirects``), not its valid. Training is registered at the frontend's input and
written one cycle later, so ``bp_update_i`` reaches no logic in the redirect cycle. Registered
copies of the redirect for the state-only flushes are not built
(``doc/known-issues.rst``); none of this has been timed by ``make synth``.

The request address comes from ``pc_q`` or the replay register, so the prediction is not on
the path into the ITCM. The late inputs (``redirect_valid_i`` and ``bp_update_i`` from
execute) enter the next-PC multiplexer, the history and the return stack near their end; the
port's ready (``itcm_req_ready_i``, ``icache_req_ready_i``) reaches only the queue's push, the
replay register, the reservation count and the port register.

What was run: ``ib_frontend`` alone (ftl) through the OpenROAD flow scripts (Yosys and ABC,
floorplan, global and detailed placement with timing-driven resizing), then OpenSTA at the
slow corner on the placed design with parasitics estimated from placement, an ideal clock,
zero input and output delays and 2 fF on the outputs. This is an estimate of the unit, not
the sign-off of the complex (``make synth``, ``make pnr``).

=================================== ================== ==========================
Path (placed, slow corner)          this RTL           variant: index decoded
                                                       from ``pc_q`` in F1
=================================== ================== ==========================
worst register to register          1.887 ns (BTB      2.133 ns (the F1 loop,
                                    training write)    ``pc_q`` -> ``pc_q``)
from the gshare counters            1.429 ns           1.544 ns
from the history register           1.196 ns           1.945 ns
from the BTB entries                1.523 ns           1.630 ns
``itcm_req_ready_i`` to a register  0.722 ns           0.640 ns
registers to ``itcm_req_valid_o``   1.034 ns           1.308 ns
registers to ``fe_instr_o``         1.326 ns           1.403 ns
cells, area                         58,900, 7,810 um2  64,000, 8,200 um2
=================================== ================== ==========================

This table was measured with the predictor tables in flops; the RAMs of "Predictor tables"
(read data after the macro's clock-to-output instead of a flop AND-OR, writes with the macro's
setup) have not been timed.

The one-hot select registers take the index decoders and their fanout trees out of the F1
loop (in the variant, the worst path spent 0.5 ns in buffers and the index decode between
``pc_q`` and the BTB multiplexer), at the cost of the small decoders at the end of the loop
and of the late ready choosing between the two candidates (0.08 ns more from
``itcm_req_ready_i``). The worst path of the unit is now the BTB training write, outside the
F1 loop. Both variants give the same cycle counts: the FTL benchmark kernel ran 188,787 cycles
(IPC 1.322) with either.

At the level of the complex, ``itcm_req_ready_i`` is a combinational grant of the ITCM
arbiter that depends on the core's execute-stage request (``doc/tcm.rst``, arbitration); a
synthesis of the complex (``make synth``) found that chain, through the frontend's next-PC,
return-stack and history registers, among its worst paths. The replay register removes it
from those registers: the grant now ends in the queue push, the replay register and the
reservation count. The table above was measured before that change and was not run again;
the grant still depends on the same-cycle core request inside the ITCM, which the frontend
cannot change.

Figures
-------

``make bench`` (ftl) before and after the repair on every redirect, the coroutine swap and the
decode redirect; targets from the requirements:

============================================ ======== ======== ======== ==========================
Figure                                       target   before   after    program
============================================ ======== ======== ======== ==========================
``ftl_ipc``                                  >= 1.25  1.314    1.315    ``ftl_bench``
``branch_taken_predicted_bubbles``           <= 1     0        0        ``branch_taken_loop``
``branch_mispredict_cycles`` (worst over     <= 4     4        4        ``branch_mispredict_align``
target alignments)
``branch_taken_predicted_bubbles_icache``    <= 1     0        0        ``branch_taken_icache``
``icache_hit_fetch_ipc``                     >= 1.9   1.933    1.962    ``icache_hit_ipc``
============================================ ======== ======== ======== ==========================

The BTB-missed direct jump (``jump_decode``, "Decode redirect"): 4 bubbles before, 3 after.

Not built
---------

* PMP checks of the fetch: done beside the frontend's fetch ports in ``ib_core``
  (``doc/pmp.rst``), not in the frontend.

Verification
------------

The top-level programs ``predictor`` (BTB ways, return-stack repair after a mispredict,
gshare), ``predictor_repair`` (the top-entry checkpoint, repair on a trap and ``mret``, the
coroutine swap) and ``jump_decode`` (the decode redirect) check the predictor through retire
timing (``doc/testplan.rst``, "I-cache and fetch path").

The unit test bench ``dv/tb_frontend`` (``make test-frontend``, which fails when a test
fails; ftl, channel, and ftl with ``IB_ASAP7``, whose predictor tables are then the macro
models of ``dv/tb_common/asap7``) runs the frontend against an
ITCM model with double-bit and bus-error injection, an I-cache port model with random or fixed
latency and tagged responses, random redirects, back-pressure from decode and a reference
predictor (its expectations follow this page: the return stack is restored on every redirect,
the top entry included; the redirect driver forms the checkpoints as the backend does); the
top-level programs of ``dv/tests/cases`` run it inside the whole complex. The assertions at the
end of each module check the fetch-port handshake
(``a_itcm_rsp_after_grant``, ``a_one_port``, ``a_icache_rsp_outstanding``: an I-cache response
only for a queued, unanswered request), the reservation (``a_resv_range``, ``a_resv_itcm_only``,
``a_no_overflow``), the queue (``a_push_fits``, ``a_slot0_held``), the BTB (one way per slot),
the gshare (``a_row_sel_matches``, ``a_sub_sel_onehot``, ``a_train_read_before``: a training is
the one whose word was read in the cycle before, ``a_walk_once``), the predictor tables' RAMs
and bypass registers (``a_lookup_word_matches``, ``a_train_word_matches``,
``a_target_matches``: the word or target a lookup or training gets is the last one written,
against a copy of the table in flops that applies every write at its edge;
``a_target_write_onehot``) and the redirect timing (``a_redirect_empties``). The reference
predictor checks in every test that nothing is predicted taken before the end of the
initialization walk. ``frontend_gshare`` tests ``ib_gshare`` alone against a reference table
(``doc/testplan.rst``); with the bypass of the training read or of the lookup removed it fails
(tried once by hand, not kept as a mutant).
