Verification environment
========================

The top-level test bench runs bare-metal programs on ``ib_top`` and checks every retirement
against the reference model. It is a class-based SystemVerilog environment of plain classes
(transaction, agents with their drivers and monitors, a scoreboard, an environment, tests);
there is no factory, no phasing and no configuration database. It runs in Verilator 5 with
``--binary --timing --assert -Wall``; waivers are in ``dv/tb/ib_tb.vlt``, each with its reason.
The unit benches (``dv/tb_*``) build the same way, with every warning on and fatal:
``lint/verilator.vlt`` waives for the design what ``make lint`` waives, and a ``.vlt`` file
beside each bench (``dv/tb_<name>/tb_<name>.vlt``) holds the bench's own waivers, each scoped to
its files and rule and with its reason. The test plan is ``doc/testplan.rst``.

Structure
---------

::

   ib_tb_top (dv/tb)                      clocks 425 / 100 / 50 MHz, resets, DUT, probes
     ib_top dut #(Cfg)                    IB_CFG_CHANNEL selects channel, else ftl
     ib_axi_if  u_saxi  <- ib_axi_master_agent  host loads and DMA (mst_cb)
     ib_axi_if  u_iaxi  <- ib_axi_mem_agent     instruction master memory, read only (slv_cb)
     ib_axi_if  u_daxi  <- ib_axi_mem_agent     data master memory (slv_cb)
     ib_periph_if u_pp  <- ib_periph_agent      sequencer registers, console, counter
     ib_irq_if  u_irq   <- ib_irq_agent         interrupt sources (held low) and NMI
     ib_apb_if  u_apb   <- ib_apb_agent         APB4 debug master (debug clock)
     ib_ctrl_if u_ctrl  <- ib_env               resets, fetch enable, boot address
     ib_probe_if u_probe  dut.u_core.retire_o, the core's and the AXI side's DTCM
                          requests, dut.core_rst_n, nmi_i, dut.core_sleep, fault outputs
                            -> ib_retire_monitor -> ib_checker -> reference model (DPI-C)
                            -> ib_dtcm_wait_monitor, ib_nmi_monitor
   ib_env_pkg (dv/env)                    every class, one per file, and the DPI imports
     ib_test_prog | ib_test_dma | ib_test_reset | ib_test_apb_idle | ib_test_nmi
                                                                      (+test=<name>)

Every interface has a clocking block: inputs are sampled just before the clock edge, outputs
are driven just after it, so that every handshake is seen at the edge where it happens. One
AXI interface, ``ib_axi_if``, serves the master and both memory agents; as the DUT drives
half of its signals in each role, it has a sampling block only, and its agents drive with
nonblocking assignments when that block wakes them. The
AXI interfaces are 64 bits wide; the 32-bit channel configuration uses their low lanes.

Classes
-------

``ib_tb_cfg``
   The DUT configuration's sizes (from the harness) and the plusargs of the run.
``ib_axi_txn``
   One AXI4 burst: beat addresses and byte lanes by the AXI4 formulas for FIXED, INCR and
   WRAP; random legal bursts inside a window drawn with ``$urandom`` (Verilator's
   ``randomize()`` is too slow for continuous traffic).
``ib_agent_base``
   Name, run settings and error record (count, first message) shared by every agent.
``ib_axi_master_agent``
   The host on the slave port: one thread steps the five channels each cycle with random valid
   gaps and random BREADY/RREADY; W data may lead its address. Responses are matched by ID in
   issue order and checked; completed writes are passed to the model
   (``ib_model_mem_write``); the DMA generator's reads are compared with the model's memory,
   except for words that a write of the host or a store of the core may have changed while
   the read was in flight. A DMA generator keeps random bursts in flight in a window; a
   measurement counts W beats per cycle. At a reset every burst in flight is dropped.
``ib_mem_image``
   The memory behind both AXI masters: Memory (0x8000_0000) and Uncached memory
   (0xC000_0000) as one sparse byte image, shared by the instruction and the data master's
   agents. ``ib_env`` fills it from the program's segments in those regions (segments in the
   TCMs go through the slave port as before).
``ib_axi_mem_agent``
   An AXI4 memory behind a DUT master over ``ib_mem_image`` (the Device region is the data
   agent's own register space, which reads back what was written): random ready and latency,
   responses reordered across IDs and in order per ID, INCR, WRAP and FIXED beats at the AXI4
   beat addresses, SLVERR by probability and DECERR by window; ``inject(base, bytes, kind,
   count, latency)`` makes the next ``count`` bursts that touch a window answer SLVERR or
   DECERR, never answer (that burst and every later one of its ID wait forever, for the fault
   collector's timeout) or answer after exactly ``latency`` cycles. A burst that answers an
   error writes nothing. Traffic is expected only once the unit behind the master is built
   (the model's ``mem``, ``uncached`` and ``device`` settings); before that any request is an
   error. Both caches are built and both settings are on, so the agents serve the caches'
   traffic in every top-level test; ``dv/tb_env/tb_axi_mem.sv`` (``build/test/env/tb_axi_mem.result``, part of ``make
   test``) drives one agent from a small master: INCR and WRAP read data, RLAST, reordering
   across IDs with order kept per ID, a write with strobes, each injected error, no error on
   legal traffic, and four planted rule violations that the checker must report.
``ib_axi_checker``
   The AXI4 rules visible on the DUT's side of a master port, every cycle: no VALID in reset
   and none unknown, VALID held with a stable payload until READY on AR, AW and W, AxBURST not
   reserved, AxSIZE within the bus, INCR inside a 4 KiB page, WRAP of 2, 4, 8 or 16 beats at an
   aligned address, FIXED of at most 16 beats, at most ``AxiMaxReads`` reads outstanding; the
   agent adds WLAST on the last beat of each burst and WSTRB inside the active lanes.
``ib_mem_compare``
   At the end of every top-level test (``ib_test_base::memory_check``, 64 cycles after the
   end so that the store buffer drains, and after the test's DMA has drained): every word of
   both TCMs, read through the SRAM backdoor and corrected for a single-bit error, against the
   model's memory (a word the model marks as uncorrectable is skipped; any other bad codeword
   fails); and the memory image against the model over every word either holds in Memory
   and Uncached memory (Memory only when the program ends with its final cache flush:
   ``+no_compare_cached`` leaves Memory out for a program that does not). A lost store or
   write-back, or a DMA write at the wrong place, fails the test. ``reset_traffic`` compares
   the image only: bursts cut by its reset wrote TCM bytes that the model never hears of.
``ib_periph_agent``
   The sequencer registers: the first 4 KiB of the window read back what was written (as on
   Spike), the console at 0x4000_0000 prints lines, a free-running counter at 0x4000_0200;
   read data in the cycle after the request and random otherwise; protocol checks. Each read
   it answers is queued; the checker hands the word to the model as the expected value of the
   load that retires with that address (a retired peripheral load with no read on the port
   fails the test).
``ib_irq_agent``, ``ib_apb_agent``
   Interrupt and NMI levels; APB4 transfers with a bounded wait for PREADY.
``ib_retire_monitor``, ``ib_checker``
   The monitor samples both retire slots every cycle; the checker (scoreboard) calls
   ``ib_model_retire`` or ``ib_model_interrupt`` per record and stops at the first mismatch;
   built with ``TB_RETIRE_PRIV_CSR=1`` (``+define+IB_RETIRE_PRIV_CSR``, for a tree whose
   ``ib_retire_t`` has the fields ``priv``, ``csr_we``, ``csr_addr`` and ``csr_wdata``) it
   hands them to ``ib_model_retire_ext`` first, so that the privilege and the CSR write of every
   record are compared too, and the trace shows the record's privilege; in this tree the
   record has no such fields and the build leaves the define out; it notes the retire slot
   of every trap, and at the end every instruction that the program names with a symbol
   ``ib_trap_slot<s>_<name>`` must have trapped in slot ``s`` at least once (the premise of
   a directed trap test: a test that says an instruction faults in the younger slot checks
   that it did),
   writes the Spike-format trace, ends the test at the tohost store, and records the
   measurement window (stores to 0x4000_0F00..0F08, ``sw/ib_drv.h``). It also tells the
   model of the core's debug mode from the probe (``doc/model.rst``, "DPI checker"): each
   entry with the core's ``dpc`` and ``dcsr``, each resume, and each abstract register access
   the core answered (a write applied, a read compared), so that the retire stream is
   compared across halts and single steps.
``ib_store_monitor``
   Every write of the core into ITCM or DTCM (the handshakes of the LSU's data port of each
   TCM) and onto the peripheral port (as the peripheral agent took it) against the retired
   writes that the checker accepted from the model (stores, successful SCs, AMO writes), in
   program order per port: word address, byte enables and the
   data in the enabled lanes. A store drains after it retires, an SC or AMO writes just before
   it does; the two streams are matched in either order. An unexplained or differing write
   fails the test at once; at the end at most four retired stores (the largest store buffer)
   may still be missing. A core reset clears both streams.
``ib_dtcm_wait_monitor``
   The longest wait of a core DTCM access (request valid, not ready), the longest wait of a
   DTCM load from the cycle it leaves execute to the grant of its word, and how many core
   accesses met an AXI-side request for their bank (the measurement needs some). Both waits
   count only cycles after the DTCM initializer has written every word: until then every
   request waits (``doc/tcm.rst``, "Initializer"), and the specification's bound of four
   cycles applies to an initialized TCM, as in the probe's ``a_dtcm_core_wait_bound`` and
   ``a_itcm_core_wait_bound``.
``ib_nmi_monitor``
   Rising edges of nmi_i as the DUT samples them, NMI entries on the retire port (matched to
   the edges in order), and the cycles from each edge to the handler's first retirement.
``ib_bench_stats``
   The figures of ``make bench`` from the window's retire timestamps (definitions in
   ``doc/testplan.rst``).
``ib_instr_gen_cfg``, ``ib_instr_gen_base``, ``ib_instr_gen_ops``, ``ib_instr_gen_flow``, ``ib_instr_gen``
   The random instruction-stream generator of ``ib_test_random``: the knobs (one
   ``randomize()`` per program), then a class hierarchy of one file each: state and
   emission, the instruction classes, the control transfers, and the program (prologue,
   body of items and bounded loops, epilogue, trap handler, layout, ELF and assembler
   output).
``ib_env``
   Builds the agents, resets the DUT (each reset released at a random point of the period),
   loads the program into the model and through the slave port while the core is held, reads
   the start of each segment back, raises fetch enable, and gathers agent errors.
``ib_test_base`` and the tests
   Run to the tohost store under the watchdog (``+timeout=<cycles>``, default 2,000,000), check
   the end, print cycles, retired instructions and IPC, then ``PASS <name>`` or
   ``FAIL <name>: <first failure>``. ``ib_test_dma`` adds continuous DMA and the polled flag,
   ``ib_test_reset`` a reset under traffic and a clean rerun (``ib_test_icache_reset`` a reset
   while an I-cache refill is in flight), ``ib_test_apb_idle`` debug-port
   accesses outside the register map, ``ib_test_debug`` the debug bring-up (halt, register and
   memory access, single step, resume), ``ib_test_nmi`` NMI pulses (when the core sleeps in wfi, after a random delay, and
   when the program asks for one through ``IB_TB_NMI_ARM``, a given number of cycles after
   that store retires), the check that each pulse was taken once and, with
   ``+nmi_latency``, the NMI latency.

Software
--------

``sw/crt0.S`` sets gp, tp and sp, installs its trap entry, zeroes ``.bss`` and calls
``main``; ``.data`` is loaded in place by the host. ``main``'s return value r ends the test with
tohost = (r << 1) | 1. The trap entry calls the hook of ``sw/ib_drv.h`` if one is installed;
otherwise an exception ends the test with code 0x180 + mcause (an interrupt with 0x1C0 +
its code), which is never 0 modulo 256, so Spike, whose exit status is the code modulo 256,
fails such a run too. ``sw/link_ftl.ld`` and
``sw/link_channel.ld`` place code and constants in ITCM, ``.tohost``, data, ``.bss`` and the stack
in DTCM, and keep the top 1 KiB of DTCM free for DMA. ``sw/sw.mk`` builds
``build/sw/<cfg>/<name>.elf`` and ``.dis`` from ``dv/tests/cases/<name>.S`` or ``.c``.

Spike runs the same ELF with the platform of ``dv/tests/cases/spike/<cfg>.dts`` (ITCM, DTCM
and 4 KiB of the peripheral window as memory; no UART, whose default address is the ITCM
base).

Running
-------

================================================= ============================================
Command                                           Does
================================================= ============================================
``make run PROG=<name|file.elf> CFG=<cfg>``       runs one program; prints console output,
                                                  pass or fail, cycles, retired instructions
                                                  and IPC; ``TRACE=1`` writes the retire trace
``make build/test/top/<cfg>/<name>.result``       one top-level test (log, trace and result
                                                  beside it)
``make build/test/top/<cfg>/spike_<name>.result`` the Spike comparison of one program
``make bench``                                    the seven measured figures with pass or miss
``make build/test/bench/<figure>.result``         one figure against its target, as a test
                                                  of ``make test``
``COVERAGE=1``                                    builds with ``--coverage-user`` and writes a
                                                  coverage file per run
``TB_RETIRE_PRIV_CSR=1``                          builds the checker for a retire record with
                                                  ``priv``, ``csr_we``, ``csr_addr`` and
                                                  ``csr_wdata`` (not this tree's)
================================================= ============================================

Plusargs: ``+test=`` (prog, dma, reset, apb_idle, debug, nmi, ecc, lrsc_dma, random), ``+elf=``,
``+tohost=``, ``+trace=``, ``+timeout=``, ``+bench=``, ``+bench_pc=``, ``+dma_base=``,
``+dma_bytes=``, ``+dma_partial_pct=``, ``+nmi_latency``, ``+nmi_wake_max=``,
``+no_backpressure``, ``+verbose``, ``+name=``, ``+daxi_rd_slverr_base=<hex>`` with
``+daxi_rd_slverr_bytes=<n>`` and likewise ``_rd_decerr_``, ``_wr_slverr_``, ``_wr_decerr_`` (and
``+iaxi_rd_*``): error windows of one direction of a memory agent, whose bursts mark their words as
error words in the model (``dv/env/ib_axi_mem_agent.sv``), ``+model_<key>=<hex>`` (a reference-model
setting, ``doc/model.rst``), ``+no_compare_cached`` (the end-of-test comparison leaves Memory out);
Verilator's ``+verilator+seed+N`` and ``+verilator+rand+reset+2``.
