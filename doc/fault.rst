Fault collector
===============

The fault collector bounds every hang in time and reports every detected fault. It is made of

* two AXI master adapters (``ib_axi_timeout``), one between each cache's AXI master and the
  top-level AXI ports: the instruction master (read channels only) and the data master (all
  five channels); they allocate the pin IDs, time every handshake and run on the power-on
  reset;
* a peripheral timeout unit (``ib_periph_timeout``) between the load-store unit's peripheral
  port and the ``pp_`` pins;
* the collector itself (``ib_fault``): the event queue and error log (``ib_fault_log``), the
  registers (``ib_fault_regs``), the retire watchdog (``ib_retire_wdt``) and the windowed
  watchdog (``ib_window_wdt``, on ``wdt_clk_i``).

All of it runs on ``clk_i`` except the windowed watchdog's counter. The RTL is in
``rtl/fault`` (``rtl/fault/fault.f``). The registers are block 2 of the system-register bus
(``doc/architecture.rst``, "System-register bus"): byte address 0x5000_2000 + offset.

This page is the specification of the fault collector: every rule below is what the RTL does,
and a model or a test can be written from it. "Cycle" means a ``clk_i`` cycle unless it says
``wdt_clk_i``.

Block diagram
-------------

::

   I-cache --AXI--> ib_axi_timeout (I, read only) --> iaxi_* pins   (power-on reset)
   D-cache --AXI--> ib_axi_timeout (D, all)       --> daxi_* pins   (power-on reset)
   LSU --periph--> ib_periph_timeout              --> pp_* pins
                          | events, limits, injection
   TCMs, caches, LSU --> ib_fault: event queue -> log -> registers (sysreg block 2)
                         retire watchdog (retire port, core_sleep)
                         windowed watchdog (wdt_clk_i) <-> ib_sync_handshake
                         -> fault_nmi (into the core's NMI), fault_o, fault_fatal_o,
                            safe_state_o, *_inject (to the TCM and cache arrays),
                            scrub_interval

Event sources
-------------

Every source presents at most one ``ib_err_event_t`` a cycle (``doc/architecture.rst``,
"Interfaces between units"). An event is valid when at least one of ``corrected``,
``uncorrected``, ``fatal`` is set. Its class is the highest flag set: fatal, then
uncorrected, then corrected. The collector has 16 source inputs, numbered:

====== ==================================== ============================================ =======
Input  Source                               Events (``src``)                             Class
====== ==================================== ============================================ =======
0-3    ITCM fetch, core, AXI, scrubber      ``ERR_SRC_ITCM_*``; ``ERR_SRC_TCM_RMW``      as sent
                                            (core: a lost partial store, fatal)
4-7    DTCM (fetch, unused), core, AXI,     ``ERR_SRC_DTCM_*``; ``ERR_SRC_TCM_RMW``      as sent
       scrubber                             (core: a lost partial store, fatal)
8      I-cache                              ``ERR_SRC_ICACHE``                           as sent
9      D-cache                              ``ERR_SRC_DCACHE``                           as sent
10     load-store unit (``lsu_err_event``)  as sent (a failed imprecise store)           as sent
11     instruction AXI timeout unit         ``ERR_SRC_AXI_TIMEOUT``,                     unc.
                                            ``ERR_SRC_AXI_READ``
12     data AXI timeout unit                ``ERR_SRC_AXI_TIMEOUT``,                     unc.
                                            ``ERR_SRC_AXI_READ``, ``ERR_SRC_AXI_WRITE``
13     peripheral timeout unit              ``ERR_SRC_PERIPH_TIMEOUT``                   unc.
14     retire watchdog                      ``ERR_SRC_RETIRE_WDT``                       fatal
15     windowed watchdog                    ``ERR_SRC_WINDOW_WDT``                       unc.
                                                                                         first,
                                                                                         fatal
                                                                                         second
====== ==================================== ============================================ =======

The AXI timeout units are the source of every AXI error event: a SLVERR or DECERR read or
write response is logged by them (with the transaction's address), so the caches do not
report AXI responses themselves. Inputs whose unit is not built yet are tied to zero in
``ib_top``.

Fields that a source does not have are zero. A TCM's core port reports a byte or halfword
store whose read-modify-write found a double-bit error (the store has retired and its bytes
are lost) as a fatal event: ``src`` = ``ERR_SRC_TCM_RMW``, ``addr`` the word's byte address,
``syndrome`` the SECDED syndrome, ``be`` the store's byte enables, ``uncorrected`` set as well
(``doc/tcm.rst``, *Read-modify-write*). At reset it requests the NMI (``NMI_EN.FATAL``) and
sets the safe state (``SAFE_EN.FATAL``). The fields the fault collector's own sources set:

* AXI master adapters: ``addr`` = AxADDR of the transaction, ``id`` = its pin ID (the cache's
  own ID unless that one was busy, "AXI master adapters" rule 2), ``master`` = 1 for the
  instruction master, 0 for the data master, ``be`` = 0, ``way`` = 0, ``syndrome``: bits [1:0]
  the response given to the cache (``10`` SLVERR, ``11`` DECERR), bit 2 injected (the error or
  the missing response was forced by ``INJ_AXI``), bit 3 stray response (an R or B beat whose
  ID has no outstanding transaction; ``addr`` = 0), bit 4 the address was not accepted by the
  port before the timeout, or never sent (a refused request), bit 5 (``ERR_SRC_AXI_TIMEOUT``)
  the transaction is a write, bit 6 (``ERR_SRC_AXI_TIMEOUT``) a W beat was not accepted,
  (``ERR_SRC_AXI_READ``) RLAST early or late, (``ERR_SRC_AXI_WRITE``, fatal) a write burst cut
  by a core reset.
* Peripheral timeout unit: ``addr`` = the request's address, ``be`` = its byte enables,
  ``syndrome`` bits [1:0] = 1 timeout, 2 error response (``pp_err_i``), bit 2 injected, bit 3
  the request was a write.
* Retire watchdog: ``addr`` = PC of the last instruction that retired (0 if none since reset),
  ``syndrome`` = 0.
* Windowed watchdog: ``addr`` = 0, ``syndrome`` bit 0 no refresh before the timeout, bit 1
  refresh before the window opened, bit 2 wrong key, bit 3 second fault.

Event queue and log
-------------------

**Input registers.** Each source input has one holding register. An event on input *i* is
taken into it when it is empty or when its content moves on in the same cycle; otherwise the
event is dropped and ``CNT_OVF.QUEUE_DROP`` counts it. A round-robin arbiter (``ib_arb_rr``)
picks one full holding register a cycle; its event leaves the queue in that cycle and reaches
the log through a pipeline register in the next. An event therefore waits at most 16 cycles
in the queue, and a source that sends one event in each of two consecutive cycles loses none
of them while no other source is busy.

**Log.** The log is a FIFO of ``Cfg.FaultLogEntries`` entries (8 in ftl, 4 in channel). The
event that leaves the queue is counted in the counter of its class (``CNT_CORR``, ``CNT_UNC``,
``CNT_FATAL``) and written at the tail of the log, one cycle after it left the queue, with the
timestamp ``TIME`` of the cycle it left the queue.
When the log is full the event is not stored and ``CNT_OVF.LOG_OVF`` counts it (it is still
counted in its class counter). Software reads the oldest entry at ``LOG_INFO``, ``LOG_ADDR``,
``LOG_TIME`` and removes it by writing ``LOG_CTRL.POP``; ``LOG_CTRL.CLEAR`` empties the log.
A pop, a clear and a write to the log in the same cycle: the clear wins over both (the
written event is lost and not counted as overflow); a pop and a write of a full log in the
same cycle store the new event.

**Arrival effects.** In the cycle an event is presented on an input (before the queue, so a
dropped event has them too):

* a fatal event sets ``fault_fatal_o``;
* an event of a class enabled in ``SAFE_EN``, and the second fault of the windowed watchdog
  whatever ``SAFE_EN``, sets ``safe_state_o``;
* an event requests the NMI when (uncorrected and ``NMI_EN.UNC``) or (fatal and
  ``NMI_EN.FATAL``) or (corrected and ``NMI_EN.CORR``) or (first fault of the windowed
  watchdog and ``NMI_EN.WDT``).

``fault_fatal_o`` and ``safe_state_o`` are set one cycle after the arrival and stay set until
the core reset. ``fault_o`` is high while the log holds at least one entry.

**NMI.** ``fault_nmi`` goes to the core as ``nmi_i || fault_nmi``; the core takes an NMI on a
rising edge. At reset only fatal events and the windowed watchdog's first fault request the
NMI (``NMI_EN`` = FATAL | WDT): they have no trap of their own. An uncorrected error of a load
or a fetch, and an AXI error or timeout of a load, already give a precise access fault, and an
NMI on top of it would overwrite that trap's ``mepc`` and ``mcause`` (the NMI has no state of
its own, ``doc/backend.rst``); software that wants the NMI for uncorrected events (for
example for AXI timeouts of write-backs and stores) sets ``NMI_EN.UNC``.

An NMI request in a cycle in which ``fault_nmi`` is low makes ``fault_nmi`` high for the next
cycle; a request in a cycle in which ``fault_nmi`` is high sets a pending bit, which makes
``fault_nmi`` high again one cycle after it fell (and clears). ``fault_nmi`` is therefore high
one cycle after the arrival of the event, every pulse is one cycle long and a rising edge,
requests in consecutive cycles give one pulse every two cycles, and several requests while a
pulse is pending give one pulse.

Timeouts
--------

AXI master adapters
~~~~~~~~~~~~~~~~~~~

Each master has one adapter (``ib_axi_timeout``: ``ib_axi_timeout_rd`` for AR and R,
``ib_axi_timeout_wr`` for AW, W and B on the data master) between the cache and the pins. It
has ``Cfg.AxiMaxReads`` read slots and, on the data master, as many write slots; a slot holds
one transaction from the cycle its address is taken from the cache until the cache has its
last response and the port has given the last beat of its response (or never will). The
adapter runs on the power-on reset (see rule 12). Rules:

1. **One transaction per cache ID and direction.** An AR (AW) from the cache is taken only when
   no live read (write) slot holds the same cache ID; otherwise ``arready`` (``awready``) to the
   cache stays low, so the responses of one cache ID stay in order.
2. **Pin IDs.** A taken request gets a pin ID from the 16: its own cache ID while no slot of
   either direction holds that pin ID, otherwise the lowest free ID (reads) or the highest free
   ID other than the read's (writes). A slot holds its pin ID until its response is done, also
   while it is quarantined (rule 7) or orphaned by a core reset (rule 12), so no ID is ever held
   by two transactions and a response is never mistaken for a later transaction's. The
   response goes to the cache under the cache's ID.
3. **Pins from flops.** A taken AR or AW goes to the pins through a two-entry skid buffer, W
   beats through another in the order of the taken AWs (AWVALID does not wait for WVALID and
   the reverse), and R and B come from the pins through a skid buffer each: ``arvalid``,
   ``awvalid``, ``wvalid``, ``rready``, ``bready`` and every payload pin are flops, and no path
   runs from a pin to the cache in the same cycle. Each direction adds one cycle of latency and
   keeps one beat a cycle.
4. **Counter.** Each slot counts cycles from the cycle after its address was taken and restarts
   (value 1 in the next cycle) on every progress of the slot, seen at the pins: the address
   accepted there, a W beat of it accepted there or taken from the cache, an R beat or the B of
   it taken from the pins, a completion beat given to the cache. While a response beat of the
   slot is offered at the pins or waits in the adapter's R or B register for the cache, the
   counter holds. The limit is ``AXI_HS_TMO`` while the slot's address or one of its W beats is
   presented at the pins and not accepted, else ``AXI_TMO_I`` or ``AXI_TMO_D`` (16 bits each, 0
   disables that limit). The limits therefore count at the pins, as if the registers were not
   there.
5. **Expiry.** A slot expires in a cycle when its counter is at or above its limit, it has no
   progress in that cycle and no response beat of it is offered at the pins or held in the
   adapter (a limit lowered below a running counter expires the slot at once). **Same-cycle
   rule: a response beat that the port offers in the cycle the limit is reached wins**: it is
   taken and passed to the cache as usual and no timeout fires. From the cycle after an expiry
   on, every beat of that pin ID is dropped, so a transaction is never completed twice.
6. **Completion.** After an expiry the adapter completes the transaction toward the cache: a
   read gets all its remaining beats with RRESP = SLVERR, RDATA = 0 and RLAST on the last; a
   write gets one SLVERR B after the cache has given its last W beat (the remaining W beats
   are taken and dropped), and the W beats the port still misses are sent with WSTRB = 0 and
   WLAST on the last, so the W order at the pins stays aligned with the AWs.
7. **Quarantine and late responses.** An expired slot whose response can still come keeps its
   pin ID quarantined (``AXI_QUAR_I``/``_D``) until the late response ends (RLAST or the B),
   which is dropped and counted once in ``AXI_LATE``, or until software writes 1 to the ID's
   bit (a write is released only while no W beat waits at the pins; an ID whose address is
   still presented, ``AXI_ISO.HELD``, is not released).
8. **Isolation.** An AR, AW or W beat not accepted within ``AXI_HS_TMO`` expires its slot as
   above (the address or beat stays presented: a VALID is never withdrawn) and isolates the
   master (``AXI_ISO``). While a master is isolated, and while every slot of a direction is
   quarantined, every new request of it is refused: a read gets its len + 1 SLVERR beats at
   once, a write has its W beats taken and dropped and one SLVERR B, and the first refusal of
   a run is logged (``ERR_SRC_AXI_READ``/``_WRITE``, syndrome bit 4). Writing 1 to the master's
   ``AXI_ISO`` bit releases it; software does so after resetting the slave behind it.
9. **Burst length.** The cache always gets len + 1 beats with RLAST on the last. A burst whose
   RLAST comes early gets its missing beats with SLVERR; a burst without RLAST on its last
   expected beat gives that beat as the last with SLVERR and the port's further beats are
   dropped until its RLAST. Either is logged once (``ERR_SRC_AXI_READ``, syndrome bit 6).
10. **Error responses and stray responses.** A SLVERR or DECERR from the port is passed to the
    cache; the first error beat of a read and an error B are logged (``ERR_SRC_AXI_READ``,
    ``ERR_SRC_AXI_WRITE``, syndrome = the response). An R or B whose pin ID has no slot waiting
    for it is taken, dropped and logged with syndrome bit 3.
11. **Events.** Each slot has a timeout report bit and one for the other reports; a slot is not
    reused before its reports have been sent. One report a cycle leaves the adapter on its
    event output, from a register. Order: timeouts first (read slots, then write slots, lowest
    first), then the read half's other reports (slots, refusal, stray), then the write half's.
    A timeout is on the collector's input at most 2 + (number of slots) cycles after the
    expiry: with the limit *N* and ``NMI_EN.UNC`` set, the NMI of a response that never comes
    rises at most *N* + 11 cycles after the last progress of its transaction on the data
    master (8 slots), within the specification's bound of the timeout plus 16 cycles
    (``axi_timeout_nmi_cycles`` and ``iaxi_timeout_nmi_cycles`` of ``make bench`` measure it).
12. **Core reset.** The adapter, its slots, its skid buffers and its registers run on the
    power-on reset. The core reset (``rst_ni``, ``ndmreset`` or the power-on reset, through
    ``u_core_rst_sync``) reaches it through a two-flop synchronizer (``ib_sync_2ff``), so the
    adapter sees it two cycles after it asserts and two cycles after it ends. While it sees the
    reset, it takes no request from the cache and gives no response to it, and every slot
    becomes orphaned: the addresses and W beats already presented stay presented until
    accepted, the W beats of every open write burst that the cache had not given are sent with
    WSTRB = 0 (nothing is written; the write is logged after the reset as a fatal
    ``ERR_SRC_AXI_WRITE`` event with syndrome bit 6, its address and pin ID), and the
    responses of orphaned slots are dropped. An orphaned slot keeps its pin ID busy (rule 2)
    until its response ends, or until it expires (then it is quarantined and logged as a
    timeout). Reports wait while the core reset holds (the collector is in reset). Reads stay
    at most ``Cfg.AxiMaxReads`` outstanding at the pins across any number of resets, as the
    orphaned slots count.
13. **Injection** (``INJ_AXI``, one 2-bit field per master: 0 none, 1 SLVERR, 2 DECERR, 3
    missing response). An armed field is taken by the next transaction that gets a slot (on
    the data master an AR wins over an AW of the same cycle), and the field reads 0 from the
    next cycle on. With SLVERR or DECERR the transaction goes to the port normally and every
    response beat of it reaches the cache with that response (logged as an error response,
    syndrome bit 2 set). With a missing response the address is not sent to the port, the
    cache's W beats are taken and dropped, and the transaction expires at its response limit
    and is completed by rule 6 without quarantine or isolation; its timeout event has syndrome
    bits 2 and 4 set. A missing response with the limit 0 never completes.

Peripheral timeout unit
~~~~~~~~~~~~~~~~~~~~~~~

The load-store unit presents a request (``rd`` or ``wr``) and holds it until a cycle in which
``ready`` is high; that cycle completes it with ``rdata`` and ``err``. The unit is transparent
while the pins answer in time: the pins see the request, the load-store unit sees the pins'
``ready``, ``rdata`` and ``err``. Rules:

1. A request starts in the first cycle ``rd`` or ``wr`` is high while no request is in
   progress; the cycle that completes a request ends it; ``rd``/``wr`` in that cycle belong to
   the completed request, and the next request starts one cycle later at the earliest.
2. The counter holds the number of cycles since the start (0 in the start cycle *S*, *k* in
   cycle *S* + *k*); the limit is ``PP_TMO`` (16 bits, 0 disables). A request completes from
   the pins when ``pp_ready_i`` is high in a cycle after its start (``pp_ready_i`` in the
   start cycle is ignored). When the counter equals the limit in a cycle without
   ``pp_ready_i``, the unit completes the request toward the load-store unit in that cycle
   with ``ready`` = 1, ``err`` = 1, ``rdata`` = 0: a request started in cycle *S* is
   completed in cycle *S* + ``PP_TMO`` at the latest. Same-cycle rule: ``pp_ready_i`` in the
   limit cycle wins and completes the request normally.
3. After a timeout the pins keep the request (from a copy in the unit) until ``pp_ready_i``;
   that answer is dropped. A new request of the load-store unit meanwhile does not reach the
   pins: it waits and counts toward its own limit, reaches the pins in the cycle after the
   late answer, or is completed with ``err`` at its limit.
4. An error answer (``pp_err_i`` with ``pp_ready_i``) is passed on and logged (syndrome 2).
   Every timeout is logged (syndrome 1). The event leaves the unit from a register, in the
   cycle after the completion; ``fault_nmi`` rises one cycle later. A late answer after a
   timeout is not logged.
5. **Injection** (``INJ_PP``: 0 none, 1 error, 2 timeout; 3 is not taken and acts as 0).
   The next request that starts takes the armed mode (the field reads 0 from the next cycle)
   and does not reach the pins. With
   error it completes one cycle after its start with ``err``; with timeout it completes at its
   limit with ``err`` (with the limit 0: never). Both are logged with syndrome bit 2.

Retire watchdog
~~~~~~~~~~~~~~~

The counter counts cycles in which no instruction retires (no ``valid`` record, trap records
included, on the retire port) while the core is awake: not waiting in ``wfi``
(``core_sleep``), not halted by debug (input tied to 0 until the debug module exists) and with
``fetch_enable_i`` high. A retirement, sleep, halt or ``fetch_enable_i`` low resets it to 0.
After ``RWDT_LIMIT`` such cycles in a row (24 bits, 0 disables; reset value 0) the next one
fires: the watchdog sends one fatal event with the PC of the last retired instruction (0 if
none since reset), on its output one cycle later, and then stays silent until the next
retirement. The reset value 0 keeps the watchdog off while the host loads the TCMs.

Windowed watchdog
~~~~~~~~~~~~~~~~~

The watchdog counts ``wdt_clk_i`` cycles (50 MHz) in its own domain, reset by ``wdt_rst_ni``
(through ``ib_rst_sync``). Its configuration (``WDT_CTRL.EN``, ``WDT_TIMEOUT``,
``WDT_WINDOW``) is written in the core domain and sent whole through an ``ib_sync_handshake``
each time one of them changes (a change during a crossing is sent after it;
``WDT_STATUS.CFG_BUSY`` is high meanwhile). Refreshes cross through a second
``ib_sync_handshake``; refreshes that arrive while one is crossing merge into one (a wrong key
among them wins). Faults come back through a third one. Both domains must be reset together
(``doc/common.rst``, "Clock domain crossings").

* **Enable.** The counter runs while the received ``EN`` is 1 and restarts at 0 when ``EN``
  turns on. A new configuration while running takes effect at once and does not restart the
  counter.
* **Refresh.** Software writes ``WDT_REFRESH`` = 0x5555_AAAA and then 0xAAAA_5555 (other
  registers may be written in between). The second key sends a refresh. A write of any other
  value, of the second key without the first, or of the first key twice, sends a wrong-key
  refresh. While disabled, refreshes are ignored.
* **Window.** ``WDT_WINDOW`` must be below ``WDT_TIMEOUT``; a timeout of 0 faults at once. A
  refresh with the counter at or above ``WDT_WINDOW`` and below ``WDT_TIMEOUT`` is valid: the
  counter restarts at 0 and the first-fault state clears. A refresh with the counter below
  ``WDT_WINDOW`` (early) or with a wrong key is a fault; so is the counter reaching
  ``WDT_TIMEOUT`` (no refresh in time). After every fault the counter restarts at 0.
* **First and second fault.** A fault with the first-fault state clear sets it and sends an
  uncorrected event (NMI by ``NMI_EN.WDT`` or ``NMI_EN.UNC``). A fault with it set sends a
  fatal event with syndrome bit 3, which asserts ``safe_state_o`` whatever ``SAFE_EN``.
* Latency: a fault reaches the collector's input about two to four ``clk_i`` cycles after the
  handshake request in the watchdog domain; a refresh reaches the watchdog about two to three
  ``wdt_clk_i`` cycles after the second key was written.

Error injection into the memories
---------------------------------

``INJ_MEM_CTRL.ARM`` drives ``armed`` on the ``ib_err_inject_t`` output of the target chosen
by ``INJ_MEM_CTRL.TARGET`` (0 ITCM, 1 DTCM, 2 I-cache data, 3 I-cache tag, 4 D-cache data, 5
D-cache tag; 6 and 7 reach nothing) with ``addr`` = ``INJ_MEM_ADDR``, ``on_write`` =
``INJ_MEM_CTRL.ON_WRITE`` and ``mask`` = bit ``INJ_MEM_BITS.BIT0`` set, plus bit
``INJ_MEM_BITS.BIT1`` when ``INJ_MEM_CTRL.TWO`` is set (an index above 38 sets no bit). The
other outputs are not armed. The target's ``done`` pulse clears ``ARM`` in the next cycle;
writing ``ARM`` = 0 disarms. The memory then flips those bits of the stored codeword of the
next access of that kind to the word (``doc/architecture.rst``, ``ib_err_inject_t``); the
resulting corrected or uncorrected error is reported by the memory as usual. A target that is
not built never answers ``done``. The TCMs take the injection into any access of the word
(``doc/tcm.rst``, *Error injection*): on read, the next read sees the flipped codeword and
the stored one is unchanged; on write, the next full-word or read-modify-write write stores
it flipped.

Register map
------------

Offsets within block 2 (address 0x5000_2000 + offset). Every access is a 32-bit word access
in M-mode. ``err`` is returned (a precise load or store access fault) for: a U-mode access,
an offset not listed, a write with byte enables other than 1111, a write to an RO register,
and a write to a lockable register (L) while ``CTRL.LOCK`` is set. Reads have no side effect;
WO registers read 0. Reset values apply at the core reset.

====== ================ ====== ===== ============ =============================================
Offset Name             Access Lock  Reset        Fields
====== ================ ====== ===== ============ =============================================
0x000  ``STATUS``       RO           0            [0] FAULT (``fault_o``), [1] FATAL
                                                  (``fault_fatal_o``), [2] SAFE
                                                  (``safe_state_o``), [3] LOCKED, [4] NMI
                                                  pending, [15:8] LOG_COUNT (entries held)
0x004  ``CTRL``         RW           0            [0] LOCK: write 1 sets, stays until reset;
                                                  [1] SAFE_FORCE: write 1 sets
                                                  ``safe_state_o``. Reads 0 (the lock shows in
                                                  ``STATUS.LOCKED``). Allowed while locked
0x008  ``NMI_EN``       RW     L     0x0000_000C  [0] CORR, [1] UNC, [2] FATAL, [3] WDT
0x00C  ``SAFE_EN``      RW     L     0x0000_0004  [0] CORR, [1] UNC, [2] FATAL
0x010  ``CNT_CORR``     RW           0            corrected events, saturating at
                                                  0xFFFF_FFFF; any write clears
0x014  ``CNT_UNC``      RW           0            uncorrected events, as ``CNT_CORR``
0x018  ``CNT_FATAL``    RW           0            fatal events, as ``CNT_CORR``
0x01C  ``CNT_OVF``      RW           0            [15:0] LOG_OVF: events not stored, log full;
                                                  [31:16] QUEUE_DROP: events lost at a full
                                                  input register; each saturating; any write
                                                  clears both
0x020  ``LOG_INFO``     RO           0            oldest entry: [31] VALID (log not empty),
                                                  [29:28] CLASS (1 corrected, 2 uncorrected,
                                                  3 fatal), [27:24] SRC (``ib_err_src_e``),
                                                  [22:16] SYNDROME, [15:12] ID, [11:8] BE,
                                                  [5:4] WAY, [0] MASTER; all 0 when empty
0x024  ``LOG_ADDR``     RO           0            oldest entry's address (0 when empty)
0x028  ``LOG_TIME``     RO           0            oldest entry's timestamp (0 when empty)
0x02C  ``LOG_CTRL``     WO           --           [0] POP the oldest entry (no effect when
                                                  empty), [1] CLEAR the log
0x030  ``TIME``         RO           0            cycles since the core reset, wrapping
0x040  ``AXI_TMO_I``    RW     L     0x0000_0400  [15:0] instruction-master limit, cycles, 0 off
0x044  ``AXI_TMO_D``    RW     L     0x0000_0400  [15:0] data-master limit, cycles, 0 off
0x048  ``PP_TMO``       RW     L     0x0000_0100  [15:0] peripheral limit, cycles, 0 off
0x04C  ``RWDT_LIMIT``   RW     L     0            [23:0] retire-watchdog limit, cycles, 0 off
0x050  ``WDT_CTRL``     RW     L     0            [0] EN
0x054  ``WDT_TIMEOUT``  RW     L     0x0000_C350  [23:0] timeout, ``wdt_clk_i`` cycles (1 ms)
0x058  ``WDT_WINDOW``   RW     L     0            [23:0] window opens, ``wdt_clk_i`` cycles
0x05C  ``WDT_REFRESH``  WO           --           key sequence 0x5555_AAAA, 0xAAAA_5555
0x060  ``WDT_STATUS``   RO           0            [0] ENABLED (as the watchdog domain has it),
                                                  [1] FIRST (first-fault state), [2] CFG_BUSY
0x070  ``INJ_AXI``      RW     L     0            [1:0] instruction master, [5:4] data master:
                                                  0 none, 1 SLVERR, 2 DECERR, 3 missing
                                                  response; clears when taken
0x074  ``INJ_PP``       RW     L     0            [1:0] 0 none, 1 error, 2 timeout (3 as 0);
                                                  clears when taken
0x078  ``INJ_MEM_CTRL`` RW     L     0            [31] ARM (clears on ``done``), [8] TWO,
                                                  [4] ON_WRITE, [2:0] TARGET
0x07C  ``INJ_MEM_ADDR`` RW     L     0            byte address of the word
0x080  ``INJ_MEM_BITS`` RW     L     0            [13:8] BIT1, [5:0] BIT0 (codeword bits)
0x084  ``SCRUB_INTVL``  RW     L     1024         [15:0] cycles between TCM scrub reads, 0 off
====== ================ ====== ===== ============ =============================================

Fields not listed read 0 and ignore writes. A register write takes effect in the cycle after
the request (with the response); an event arriving in the cycle a counter is cleared is lost
from that counter. ``INJ_AXI`` and ``INJ_PP`` written while a field is armed replace it. A
read of ``WDT_STATUS`` shows the watchdog domain two to three cycles late.

Software
--------

``sw/include/ib_fault.h`` gives the offsets and fields and the driver calls
``ib_fault_log_pop``, ``ib_fault_wdt_start``, ``ib_fault_wdt_refresh`` and ``ib_fault_lock``
(inline functions).

Integration in this state
-------------------------

In ``ib_top`` the timeout units sit between the caches' AXI masters and the ``iaxi_`` and
``daxi_`` ports, and between the core's peripheral port and the ``pp_`` pins; the collector
drives ``fault_o``, ``fault_fatal_o`` and ``safe_state_o`` and the core's NMI (``nmi_i ||
fault_nmi``). Until the units they connect to are built, these are tied off in ``ib_top``
(``doc/known-issues.rst``): the caches' masters are idle, the system-register bus does not
reach the registers (every register keeps its reset value: AXI timeouts 1024 cycles, the
peripheral timeout 256 cycles, both watchdogs off), the cache and load-store unit events are
zero, and ``scrub_interval`` is not connected (the TCMs scrub at ``Cfg.TcmScrubInterval``).
The TCMs' error events are logged, and both TCMs and both caches take the injection.

What was run
------------

``make -f dv/tb_fault/tb_fault.mk build/test/fault/<test>.result`` (also part of ``make
test``), Verilator with assertions on, random initial state, seed 1:

* ``tb_fault_axi``: the data-master adapter (ftl configuration, four read and four write
  slots) against a model written from the rules above, keyed by transaction (the pin ID as
  seen at the pins, the counter counted at the pins, the one-beat R and B registers between
  the pins and the cache). Random reads and writes on eight cache IDs with bursts of one to
  eight beats, random backpressure on both sides (a phase with a cache that takes one beat in
  twenty), responder gaps early, one cycle before the limit, at the limit, one cycle after it
  and much later, 3 % error responses; a power-on reset in the middle of the traffic; limits
  12, 3 and 0; twenty core resets of the cache side at random cycles with slow responses;
  then a swept same-cycle case, directed SLVERR, DECERR and missing-response injection, stray
  R and B beats, read bursts one beat short and one beat long, a response that never comes
  (its pin ID quarantined, the cache ID going on under another pin ID, both released), and
  an AR, an AW and a W beat that the port does not accept (isolation, ``HELD``, refused
  requests, release, the late response counted in ``LATE``, the count cleared). Checked: every
  pin ID held by one transaction at a time, every beat passed unchanged or completed with
  SLVERR by the model's expiry, refusal or short burst, RLAST on beat len + 1, no
  interleaving at the cache, the B only after the last W, W beats at the pins equal to the
  cache's or padded with WSTRB = 0 after an expiry or a core reset, one transaction per cache
  ID, the quarantine and late-count registers, and every event with its deadline (a timeout on
  the event output at most 2 + 2 x ``AxiMaxReads`` cycles after the expiry; a write cut by a
  core reset logged as fatal once the reset has ended). Seed 1 counted 14234 transactions,
  5783 timeouts, 40 beats offered exactly at the limit, 8336 padded beats, 3997 refused
  requests and 49 writes cut by a core reset; seeds 2 to 8 also pass. ``tb_fault_axi_i`` runs
  the same bench on the instruction-master variant (``HasWrite`` = 0, read channels only):
  6775 reads, 2596 timeouts, 38 beats at the limit, 3799 refused. Both run with 64-bit data
  (ftl); the 32-bit variant of channel is elaborated by ``make lint`` and ``make elab`` and
  runs at the top level.
* ``tb_fault_log``: ``ib_fault`` through its register port: reset values, access errors, the
  configuration outputs, one event (NMI one cycle after it, ``fault_o``, pop), an event on
  all 14 inputs in one cycle (the log holds ``FaultLogEntries`` of them, the rest count as log
  overflow, every entry matches a sent event), a 40-cycle flood (counted + dropped = sent),
  two consecutive events of one source, fatal events and the sticky outputs, reset,
  ``SAFE_EN`` and ``NMI_EN`` (the pulse count of events in consecutive cycles), the memory,
  AXI and peripheral injection registers, the lock,
  and the retire watchdog (no event with retirements, none while asleep or with fetch
  disabled, one fatal event with the last PC after a stall).
* ``tb_fault_wdt``: the windowed watchdog at 50 MHz beside a 425 MHz core clock: refreshes
  in the window, first and second fault without refresh (the first within 8 watchdog cycles
  of the timeout), early refresh, a valid refresh clearing the first-fault state, a wrong
  key, the first key twice, ``SAFE_EN`` = 0 with the second fault, ``NMI_EN.WDT``, disable
  and lock.
* ``tb_fault_pp``: the peripheral unit: answers after 1, 6, 9, 10 (the limit) and 11 cycles,
  error answers, a pins answer that never comes with a request waiting behind it, the late
  answer releasing the waiting request, injected error and timeout, and limit 0.

Six one-line faults planted by hand in copies of the RTL were each caught by its bench: the
same-cycle rule of the peripheral unit, the early-refresh check of the windowed watchdog, the
reuse of a holding register in the cycle it is emptied, WSTRB of the padding beats, the NMI
pending bit (caught once ``tb_fault_log`` counted the pulses exactly) and the ID check of the
read slots. They are not part of ``make test``.

At the top level every existing test of ``make test`` runs with the collector and its
timeout units in ``ib_top``; the environment checks that ``fault_o`` rises only after a TCM
has reported an error event and that ``fault_fatal_o`` and ``safe_state_o`` stay low (no TCM
event is fatal; ``SAFE_EN`` resets to fatal events only). The ECC tests thus drive the TCMs'
events into the collector, but nothing reads the log back at the top level.

Top-level tests of the collector through its registers (``ib_test_fault``, programs
``dv/tests/cases/fault_*.c``, both configurations, part of ``make test``; ``doc/testplan.rst``
lists what each checks): ``fault_log``, ``fault_axi_err`` and ``fault_axi_err_unit``,
``fault_axi``, ``fault_axi_unit`` and ``fault_axi_refill``, ``fault_periph`` and
``fault_periph_inj``,
``fault_wdt``, ``fault_inj_mem``, ``fault_inj_tcm``, ``fault_ecc_guard``, ``fault_rmw_lost``
(a DTCM byte store and an ITCM halfword store lost to an injected double-bit error: the fatal
``ERR_SRC_TCM_RMW`` entry with address, syndrome and byte enables, ``CNT_FATAL``,
``STATUS.FATAL`` and one NMI each, taken by the program's own trap entry with ``mnret``),
``fault_load_cycles`` (*Loads from a word with an error* in ``doc/lsu.rst``) and
``fault_campaign_1`` to ``_3``. ``fault_inj_tcm`` and ``fault_rmw_lost`` tell the test bench
of each injection through the mailbox (``EXPECT_INJ``). The expected entries come from what
the test bench injected (the ECC injector's syndrome, the data agent's AXI ID and address at the pins, the
peripheral agent's wait states) and from the rules above (the test bench times every late AXI
response at the pins and decides from rules 4 and 5 whether it times out). Every one of them
passes on both configurations (``make test``).
``make bench`` measures ``axi_timeout_nmi_cycles`` (``fault_axi_unit``: from the expiry of
the limit, as the test bench computes it from the pins, to the retirement of the NMI handler's
first instruction) and the campaign's figures (``fault_campaign`` on seed 7).

The instruction master's timeouts run at the top level in ``icache_tmo`` (``make bench``:
``iaxi_timeout_nmi_cycles``). Not run: formal proofs of the collector's blocks.
