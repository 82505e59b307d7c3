Common cells
============

The common cells in ``rtl/common`` are the only place where the design holds FIFOs, arbiters,
error-correcting codes, RAMs, clock gates and clock-domain crossings. Every
unit uses them through the ports below; ``rtl/common/common.f`` lists the files. Resets are
active low and asynchronous (``rst_ni``); datapath storage (FIFO entries, RAM words, held read
data) has no reset.

Cells
-----

===================== ============================= ==========================================
Cell                  Latency                       Behaviour
===================== ============================= ==========================================
``ib_fifo``           1 cycle; 0 with               synchronous FIFO of ``Depth`` (any value
                      ``FallThrough`` when empty    >= 1) flop entries, ``count_o``, ``flush_i``
``ib_skid_buffer``    1 cycle                       two entries, ``in_ready_o`` from a flop,
                                                    one word per cycle
``ib_arb_rr``         combinational grant           round robin; priority moves past the grant
                                                    only on ``advance_i``
``ib_arb_fixed``      combinational                 lowest index wins
``ib_find_first``     combinational, log2(Width)    index of the lowest set bit of ``Width``
                      levels                        bits (a power of two), ``found_o``
``ib_secded_enc``     combinational                 Hsiao (39,32) encoder
``ib_secded_dec``     combinational                 corrects one bit, detects two
``ib_parity``         combinational                 even or odd parity
``ib_ram_1p``         1 cycle                       one-port RAM, read data held until the next
                                                    read
``ib_ram_1r1w``       1 cycle                       one read and one write port, read during a
                                                    write of the same word returns the old word
``ib_clk_gate``       --                            latch-based clock gate
``ib_rst_sync``       ``Stages`` edges on release   asynchronous assertion, synchronous release
``ib_rst_sync_guard`` assertion 4 edges, release    synchronous assertion and release of a
                      ``Stages`` + 3                reset domain beside a running one; guard
                                                    one edge before and after, a flop copy
                                                    of the reset for masks (below)
``ib_sync_2ff``       2 to 3 destination edges      two flops per bit, levels or gray code only
``ib_sync_pulse``     2 to 3 destination edges      toggle crossing, pulses 3 destination
                                                    cycles apart; ``ResetTolerant``: a
                                                    request/acknowledge per pulse
``ib_sync_handshake`` about 2 destination edges     four-phase request/acknowledge of one word
``ib_fifo_async``     2 to 3 read edges             gray-pointer FIFO, ``Depth`` a power of two
===================== ============================= ==========================================

All valid/ready outputs of the FIFOs and the skid buffer hold ``valid`` and keep the data
stable until ``ready`` (``ib_fifo``: unless flushed). ``ib_fifo`` takes ``in_ready_o`` from
its registers only, so a full FIFO does not accept in the cycle it is read; a flush empties it
at the next edge and drops a push of the same cycle.

SECDED code
-----------

The parity-check matrix is ``H = [D | I7]``. ``ib_secded_pkg::SecdedDataColumn`` holds the
32 data columns: the weight-three vectors of seven bits in ascending order, without
``7'h07``, ``7'h19`` and ``7'h62``. All columns have odd weight and differ, so a single error
gives the syndrome of its column and a double error a nonzero even-weight syndrome. The rows
hold 13 or 14 ones, so each check bit is an XOR of at most 14 data bits. The decoder flags an
odd syndrome that matches no column (some triple errors) as uncorrectable. The check bits
also take the word address of the word (``addr_i``, 16 bits; ``SecdedAddrColumn``) and an
inversion (``SecdedInvert``), and the decoder flags the all-one codeword: ``doc/tcm.rst``,
*SECDED code and word address*, defines them. ``err_o`` is the syndrome's OR, ahead of the
correction.

RAM macros
----------

Without ``IB_ASAP7`` both RAM wrappers are behavioral models whose words are in the unpacked
array ``mem`` (``<instance>.g_model.mem``), where testbenches inject errors. With
``+define+IB_ASAP7`` they instantiate ASAP7 macros (pins from the platform's Liberty files):

=================== ====================================================================
Wrapper             Macros
=================== ====================================================================
``ib_ram_1p``       by ``Width``: fakeram7_2048x39 (39), fakeram7_256x256, fakeram7_64x256
                    (256), fakeram_256x128 (128), fakeram_256x64, fakeram7_128x64 (64),
                    fakeram7_256x34 (34), fakeram7_256x32 (32); small shapes, for an exact
                    ``Depth`` x ``Width`` only: fakeram7_64x25 (67 um2)
``ib_ram_1r1w``     fakeregfile_128x64 (275 um2), fakeregfile_64x64 (229 um2),
                    fakeregfile_32x46 (82 um2), any ``Width``, write mask tied to all ones
=================== ====================================================================

``ib_ram_1p``: the deepest macro of the width whose depth divides ``Depth`` is tiled by depth;
the upper address bits select the tile, and a registered tile select picks the read data. A
``Depth`` below every macro depth of that width uses one macro partly (for example the
1024-word banks of the smallest configuration's TCMs on a 2048-word macro). Arrays of 4096
bits or fewer, and widths no macro has, stay flops, except an array whose ``Depth`` and
``Width`` are exactly those of a small shape (64 x 25: the channel I-cache's tags, which
``ib_icache_arrays`` pads from 23 bits to 25 for it), which takes that macro.

``ib_ram_1r1w``: arrays of more than ``FlopMaxBits`` bits (a parameter, 4096 unless the
instance sets it) go into the fakeregfile shape whose tiles take the least area (the larger
macro on a tie), tiled by depth as above (``Depth`` need not be a multiple of the macro depth:
the last tile is partly used) and by width (data bits past ``Width`` are written as 0 and not
read). For example 64 x 32 takes two fakeregfile_32x46 by depth (164 um2, 14 bits a word
unused) rather than one fakeregfile_64x64 (229 um2); 96 x 100 takes two fakeregfile_128x64 by
width, 96 of their 128 words used. The predictor tables (``doc/frontend.rst``, "Predictor
tables") set ``FlopMaxBits`` to 256: at 0.29 um2 a flop (``DFFHQNx1``), 256 bits with their
write and read multiplexers take about the area of the smallest macro, so ftl's 2048-bit
gshare and 496-bit target arrays go into macros and channel's arrays of 124 and 128 bits stay
flops. Writes are whole words: the macros' Liberty files declare a bit write mask
(``wmask_in``), which the wrapper ties to all ones, so a user that changes part of a word
reads the word first.

The macros keep no read data over writes or idle cycles, so a hold register behind them keeps
the wrapper's read data until the next read; ``ib_ram_1r1w`` leaves it out with ``HoldData`` =
0, for a user that takes read data only in the cycle after its read (its read data is then
undefined in other cycles behind macros; the behavioral model holds). The 1R1W macros are
taken to read before writing on a shared clock (a read and a write of one word at one edge
return the old word, as the behavioral model does); their Liberty files do not say.

Clock gate
----------

``ib_clk_gate`` latches ``en_i | test_en_i`` while ``clk_i`` is low and ANDs the latch with
``clk_i``, so the enable needs setup to the rising edge only and the gated clock cannot glitch.
Its behavioral model is the design's only intended latch (Yosys elaborates it as a
``$dlatch``); with ``IB_ASAP7`` it is the integrated clock gate ``ICGx1_ASAP7_75t_R`` (pins
``CLK``, ``ENA``, ``SE``, ``GCLK``), which the platform keeps out of automatic mapping.

Clock domain crossings
----------------------

``ib_fifo_async`` and ``ib_sync_handshake`` read data words that were written in the other
domain and held stable while their pointer or request crosses; the paths from those data
registers into the reading domain need a maximum-delay constraint of one destination period
instead of a false path. Both domains of a crossing reset together, except for
``ib_sync_handshake`` and ``ib_sync_pulse`` with ``ResetTolerant`` = 1: either domain may then be reset alone. The
destination leaves reset unarmed (its request synchronizer shows a request) and takes no word
until it has seen the request low; the source, which sees the destination's armed state
through a synchronizer, offers nothing while the destination is unarmed and drops a request in
flight when the destination is reset. A word thus never arrives twice, nor after a
destination reset that it crossed; it can be lost, which the source's user learns by other
means (the debug module watches the core domain's reset). After a source reset a word in
flight may still arrive once or be withdrawn.

``ib_sync_pulse`` with ``ResetTolerant`` = 1 crosses each pulse by the same four-phase
request and acknowledge, with the same arming of the destination: a reset of either side
never makes a pulse, and a pulse never arrives twice. Pulses that come while one is crossing
merge into one pending pulse, which leaves once the crossing is done (the next pulse about
four synchronizer delays after the last). When the source learns of a destination reset (its
synchronized armed state falls) it drops the pulse it was crossing and the pending one; a
pulse that comes later, while the destination is still in reset, waits and arrives once after
the destination has armed again. A source reset withdraws a request not yet seen. The toggle
crossing (``ResetTolerant`` = 0) makes a pulse when the two sides' toggles differ after a
reset of one side, so it needs both domains reset together.

``ib_sync_2ff`` shows its ``ResetValue`` for two edges after a reset of its own domain, not
the source's level. A user that must not act on those values carries a constant 1 in one more
bit of the same synchronizer (reset value 0): it reads 1 from the edge on which every bit holds
a sampled value (``ib_dbg_module`` holds APB4 transfers until then). A level shorter than a
destination period may be missed; the source must hold what must be seen (the debug module's
"core out of reset" stays low for longer than a debug clock period after every core reset).

Reset synchronizers
-------------------

``ib_rst_sync`` asserts its domain's reset at once with its input and releases it
``Stages`` edges after the input rises: the domain's flops change asynchronously when it
asserts, which is safe only where every flop that reads them is reset with them.

``ib_rst_sync_guard`` is for a reset domain whose flops feed a domain of the same clock that
keeps running (in ``ib_top`` the core reset beside the power-on domain of the TCMs, the AXI
master adapters and the fault collector's log). Its
request ``req_ni`` (an asynchronous level) passes two synchronizer flops and one more flop;
the reset ``rst_no`` is then cleared and set through the data inputs of its release chain, so
it asserts and releases only at a rising edge of ``clk_i`` and the flops it resets change only
at clock edges. The request reaches ``guard_no`` at the third rising edge of ``clk_i`` after it
falls and ``rst_no`` at the fourth (three to four cycles; one edge more if the first flop
misses it); ``rst_no`` releases ``Stages`` + 3 edges after the request rises and ``guard_no``
one edge later. ``guard_no`` is a flop: low from one edge before ``rst_no`` asserts until one
edge after it releases, also for a request of one cycle; the running domain closes with it the
ports that the reset domain drives, so that no flop cleared by ``rst_no`` reaches them.
``run_o`` is a flop output for data inputs (a synthesis tool may share the flop with
``rst_no``'s; Yosys ``synth`` of the cell alone does): it equals ``rst_no`` at every edge,
falling at the edge on which ``rst_no`` asserts and rising at the edge of its release. The running
domain masks with it, before any register, the inputs it takes from the reset domain's flops
without the guard: it samples them up to the edge that clears them, from before the clear (a
timed path), and never the clear itself (a reset-to-output arc, not timed by the flow).
Once asserted, ``rst_no`` lasts at least ``Stages`` cycles. A request shorter than a clock
period may be missed. The cell's own ``rst_ni`` (the running domain's reset, asynchronous)
clears every flop at once: ``rst_no``, ``guard_no`` and ``run_o`` assert with it, without a
clock. Assertions check the guard's cover on both sides, the latency from the synchronized
request, the minimum reset length and that ``run_o`` equals ``rst_no``.

What was run
------------

``make -f dv/tb_common/tb_common.mk build/test/common/<test>.result`` for ``tb_fifo``,
``tb_arb``, ``tb_secded``, ``tb_cdc``, ``tb_cdc_reset``, ``tb_ram`` and
``tb_ram_asap7`` (Verilator, ``-Wall``, assertions on, random initial state, seed 1): random
traffic against reference models written from the rules above, a reset in the middle of the
traffic, 40 one-sided resets of a reset-tolerant ``ib_sync_handshake`` (no word twice, out of
order, corrupted or after a destination reset it crossed; traffic resumes after each), a
reset-tolerant ``ib_sync_pulse`` in both directions (21 spaced pulses arrive once each; a reset
of the source alone and of the destination alone make no pulse; a pulse sent while the
destination is held in reset arrives once after its release; 20 rounds of random pulses and
one-sided resets never give more pulses than were sent, and pulses arrive after each; the
toggle crossing fails these checks, tried on a copy of the test), the
throughput of ``ib_fifo``, ``ib_skid_buffer`` and ``ib_fifo_async``, every single and double
bit error of the SECDED code for 318 data words at random word addresses, reads of 14 words
at every address one and two bits away (uncorrectable, with the syndrome of the address
difference), the all-zero and all-one codewords at 9,363 addresses, and the RAM wrappers both
as behavioral models and as tiled macros (testbench models of the macros in
``dv/tb_common/asap7``; for ``ib_ram_1r1w`` the shapes 256 x 64, 64 x 32, 16 x 31, 64 x 64,
96 x 100, 64 x 32 and 16 x 31 without ``HoldData`` and, in flops, 32 x 46, 64 x 64 and 4 x 31,
each also checked for the macro the wrapper chose).
``make -f dv/formal/formal.mk build/formal/<cell>.result`` proves ``ib_fifo`` (Depth 3, with
and without fall-through) and ``ib_arb_rr`` (N = 16, as the fault collector uses it, 8, 4 and
3) against reference models with SymbiYosys (``abc pdr``). The ASAP7 mapping was
elaborated with Yosys against the macros' Liberty files; it has not been through placement.
