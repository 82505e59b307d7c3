Instruction trace
=================

``rtl/trace`` holds an instruction trace encoder of the RISC-V Efficient Trace specification
(branch trace, te_inst packets) and an on-chip trace buffer, so that firmware can see the
instruction flow before a hang or an unexpected NMI without stopping the core. Its registers
follow the RISC-V trace control interface (``doc/registers.rst``, "Trace registers"; C header
and driver ``sw/include/ib_trace.h``). The core never waits for trace.

Structure
---------

==================== =========================================================================
Module               Function
==================== =========================================================================
``ib_trace``         the unit: retire port and ``mtime`` in, one system-register block
``ib_trace_ingress`` registers both slots of the retire port (``ib_retire_t``) and turns each
                     record into a trace element: instruction type (conditional branch,
                     uninferable discontinuity, other) from its bits, address, next sequential
                     address, privilege, or a trap (exception or interrupt) with cause and
                     tval; qualification by the enable bits and filter 0
``ib_trace_encoder`` the branch trace algorithm for both elements of a cycle, a packet FIFO
                     of 8 entries with two writes a cycle, the resynchronization counter, packet
                     loss
``ib_trace_packer``  te_inst payload of each packet, trailing-bit compression, encapsulation
                     header, packing into 32-bit words (a 24-byte word buffer)
``ib_trace_sink``    the trace buffer: ``ib_ram_1p`` of ``Cfg.TraceBufBytes`` (ftl 4 KiB, four
                     256x32 macros; channel 1 KiB, one), start, limit, write pointer, wrap flag,
                     circular or stop-on-wrap, read pointer
``ib_trace_regs``    the trace control interface registers
==================== =========================================================================

Latency: a retirement reaches the encoder one cycle after the retire port, its packet (when it
has one) is in the FIFO one cycle later, and a packet leaves the FIFO into the packer's
register, the word buffer and the RAM in three more cycles.

Encoder
-------

The encoder implements the reference compressed branch trace algorithm of the Efficient Trace
specification ("Reference Compressed Branch Trace Algorithm") for a two-wide retirement: each
cycle it runs the algorithm for slot 0 and then for slot 1 (two copies of one function), so
that the packets are the ones a one-at-a-time encoder makes. An instruction is decided when the
next element is known (the algorithm's "next" instruction): it is held until then. For the held
instruction H and the next element N, in this order:

* H is the first qualified instruction (tracing started, or restarts after lost packets):
  format 3 subformat 0 (start) with the full address of H;
* a trap was taken between the instruction before H and H: format 3 subformat 1 with
  ``thaddr`` = 1, the address of H (the handler's first instruction), ``ecause``,
  ``interrupt`` and, for an exception, ``tval``;
* H runs at another privilege than the instruction before it (``ppccd``), or a
  resynchronization is due and no branch is unreported: format 3 subformat 0;
* the instruction before H is an uninferable discontinuity (``jalr``, ``c.jr``, ``c.jalr``,
  ``mret``, ``mnret``, ``dret``): format 2, or format 1 when branches are unreported, with the
  differential address of H; ``updiscon`` is set when N is also a trap, a privilege change or
  unqualified;
* N is a trap, a privilege change or unqualified, or a resynchronization is due with branches
  unreported: format 2 or 1 with the address of H, so that the decoder follows up to H;
* 31 branches are unreported: format 1 with ``branches`` = 0 (a full map, no address).

When N is unqualified (tracing stopped by register, or filter 0 no longer admits the
instructions), H is reported as above, and the next step that makes no packet of its own (at
the latest the one that takes the next qualified instruction, before its start packet) sends
format 3 subformat 3 (support) with ``qual_status`` = ended, reported: the decoder stops
following there.

A conditional branch's outcome is taken when N's address differs from the branch's next
sequential address; it joins the branch map (1 = not taken, oldest in bit 0) unless a format 3
packet reports H, which carries it in its ``branch`` field. Format 3 packets carry ``time``:
``mtime`` in the cycle the packet is made (``notime_p`` = 0, ``time_width_p`` = 64). A format
1 or 2 address is H minus the last address sent (differential addresses; full-address mode is
not built). ``notify`` equals the address MSB (no notification) and ``irreport`` equals
``updiscon``.

Resynchronization: with ``trTeInstSyncMode`` = 1 a counter of te_inst packets since the last
format 3 packet requests one after 2**(``trTeInstSyncMax`` + 4) packets; the next instruction
then reports its unreported branches (format 1) if there are any, and the one after it sends
format 3 subformat 0.

Not built (stated in ``trTeInstFeatures``, which reads 0): the optional return-address stack
(implicit return), the branch predictor mode, the jump target cache, sequentially inferred
jumps, full-address mode, the trigger unit's trace actions (start and stop are by register),
data trace and context (``nocontext_p`` = 1). No support packet is sent when tracing starts
(the start packet follows at once); one is sent when it ends and after lost packets.

Packet loss
-----------

The encoder's FIFO takes two packets a cycle when at least two of its eight entries are free,
and the packer takes one a cycle when its word buffer has room. When a cycle's packets find
fewer than two entries free they are dropped: the drop counter counts them, the overflow flag
(``trTeInstStallOrOverflow``) is set, and the first packet the encoder makes when room has
returned is a format 3 subformat 3 (support) packet with ``qual_status`` = trace lost
(``ienable`` 1, ``encoder_mode`` 0, ``ioptions`` 0), after which the next instruction starts the
trace again with format 3 subformat 0. Packets are only dropped whole, at the FIFO, so the
buffer always holds a sequence of complete packets.

Packet format in the buffer
---------------------------

Each te_inst payload is laid out as the specification's packet formats give it, least
significant bit first, and shortened to the fewest whole bytes whose last bit, sign-extended,
gives back the bits left out (the specification's compression of the upper bits; a decoder
extends a short payload with copies of its last bit). It is framed as a packet of the RISC-V
unformatted trace and diagnostic data packet encapsulation: one header byte with the payload
length in bytes [4:0], flow 0 [6:5] and extend 0 [7] (no source ID, no timestamp), then the
payload. Packets follow each other without gaps, byte 0 of a word in bits [7:0]. When tracing
is off and the encoder is idle, a partial word is completed with zero bytes (null packets of
the encapsulation) and written.

The encoder parameters a decoder needs (``dv/trace/ib_trace.params``): ``iaddress_width_p`` 32,
``iaddress_lsb_p`` 1, ``ecause_width_p`` 6, ``privilege_width_p`` 2, ``notime_p`` 0,
``time_width_p`` 64, ``nocontext_p`` 1, ``return_stack_size_p`` 0, ``call_counter_size_p`` 0;
the support packet's ``encoder_mode`` is 1 bit and ``ioptions`` are those of the
specification's reference encoder (5 bits).

Trace buffer
------------

The RAM sink writes one word a cycle at the write pointer, between ``trRamStart`` and
``trRamLimit``. At the limit the pointer returns to the start and ``trRamWrap`` is set
(circular), or with ``trRamStopOnWrap`` the sink stops taking words; the packer then waits and
the encoder drops packets once its FIFO is full. A register read of ``trRamData`` reads the RAM
at the read pointer in the request cycle (the packer's word waits that cycle) and answers in the
next.

Software
--------

``ib_trace_start`` (whole buffer, circular or stop-on-wrap, resynchronization period),
``ib_trace_stop`` (clears ``trTeEnable`` and waits for ``trTeEmpty``) and ``ib_trace_dump``
(copies the buffer oldest word first) in ``sw/include/ib_trace.h``.

Verification
------------

``trace_basic`` (``dv/tests/cases/trace_basic.c``, ``ib_test_trace``) traces five sessions on
both configurations: every instruction type (taken and not-taken branches, 32-bit and
compressed, calls, returns, indirect calls, a loop that fills the branch map), an ``ecall``, a
load access fault, the machine-timer interrupt, each returning with ``mret``; a session that
wraps the buffer; a session whose sink is switched off so that packets are lost (the program
checks the drop counter and the overflow flag); and a session under filter 0's address range
(two leaf functions), each call a stretch from its start packet to the support packet after
its return; and a session with privilege changes (``mret`` into a U-mode loop, which returns
with ``ecall`` from U-mode). The test bench records the retire port,
and the program's dumps are read from the reference model's memory. The decoder
``dv/trace`` (a Rust program over the ``riscv-etrace`` package, an implementation of the
Efficient Trace decoder not written here; built with cargo by ``make``, with Rust 1.88 or
later: the build machine's rustup toolchain, as ``dv/dv.mk`` says) decodes each dump with
the program's ELF and the encoder parameters, rebuilds the instruction sequence and requires
each stretch of trace between losses to equal a contiguous run of the retire log, traps (cause
and interrupt flag, and each exception's EPC) included; an ``ecall`` or ``ebreak`` that the
decoder follows as a retired instruction is an error. With ``+trace_decode_check=ended`` it
also requires every start packet after the first to follow a support packet that ended the
stretch before it. A wrapped dump is decoded from the first byte offset at which the whole
dump decodes and matches; every session is decoded, and the first one rejected fails the test.

``trace_filter`` (two sessions, ``ended`` check): filter 0 on the address range of a loop of
``addi; addi; ecall; addi; addi; bnez`` whose trap handler is outside the range, and filter 0
on U-mode only with a U-mode loop whose ``ecall`` traps go to the M-mode handler.
``trace_traps`` (``ib_test_trace_nmi``, two sessions): a ``jalr`` to an illegal instruction,
and an ``ecall`` at whose trap the test bench raises ``nmi_i``, so that the NMI is taken at the
exception handler's first instruction with nothing retired between (the NMI handler stops the
trace, as the decoder does not follow ``mnret``). Both fail on this tree
(``doc/known-issues.rst``).

``make bench`` runs ``trace_ftl`` (``dv/tests/cases/trace_ftl.c``: the FTL kernel of
``ftl_bench.c`` with trace on, circular buffer, a sync packet every 256 packets) and reports
``trace_bits_per_instr``, the bits of the last buffer's contents from its first sync packet on
per instruction the decoder rebuilt and matched (target at most 1.0), and
``trace_overflow_drops``, the drop counter at the end (target 0). Measured on ftl, seed 1:
0.272 bits per instruction (4096 bytes, 1166 packets, 120389 instructions), 0 drops, IPC 1.297
with trace on. ``trace_basic``'s sessions, dense with calls and indirect calls, measure 2.4 to
3.0 bits per instruction. The encoder decides two retirements a cycle and its FIFO takes two
packets a cycle, but the packer takes one packet a cycle and the buffer one word (four bytes) a
cycle: a sustained mix that makes more than one packet a cycle (every retirement the target of
an uninferable discontinuity, two a cycle), or packets of more than four bytes at one a cycle,
fills the FIFO and drops packets; the FTL kernel makes one packet per about 100 instructions.

Limits: an exception taken at the target of an uninferable discontinuity with no instruction
retired in between (``thaddr`` = 0 in the specification's algorithm) and a trap taken before the
first instruction of another trap's handler are reported with one format 3 subformat 1 packet
at the next retired instruction: the decoder follows the instruction sequence, but cannot place
the first trap's EPC. ``mnret`` is an uninferable discontinuity to the encoder; the decoder
package does not know it, so a trace through the NMI's return is not checked. Stop-on-wrap
and the resynchronization with branches unreported are not covered by a test yet.
