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

All of it runs on ``clk_i`` except the windowed watchdog's counter. The collector itself is
split into the event queue (``ib_fault_queue``), the log and its counters (``ib_fault_log``),
the NMI and escalation (``ib_fault_esc``), the registers and the two watchdogs; its reset
domains are given under "Reset domains" below. The RTL is in ``rtl/fault``
(``rtl/fault/fault.f``). The registers are block 2 of the system-register bus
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
   TCMs, caches, LSU --> ib_fault: event queue -> log, first-event record, counters
                         (power-on reset) -> registers (sysreg block 2, core reset)
                         NMI level and escalation (ib_fault_esc)
                         retire watchdog (retire port, core_sleep, dbg_halted)
                         windowed watchdog (wdt_clk_i) <-> ib_sync_handshake
                         -> fault_nmi (the core's fault_nmi_i), fault_o, fault_fatal_o,
                            safe_state_o, rst_req_o, *_inject (to the TCM and cache
                            arrays), scrub_interval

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
                                                                                         bark,
                                                                                         fatal
                                                                                         bite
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
* Windowed watchdog: ``addr`` = 0, ``syndrome`` bit 0 the counter reached the bark or the
  bite threshold, bit 1 refresh before the window opened, bit 2 wrong key, bit 3 bite (the
  event is then fatal).

Event queue and log
-------------------

**Holding registers.** Each of the 16 inputs has one holding register. An event on input *i*
is taken into it, with the low 5 bits of ``TIME`` in its arrival cycle, when it is empty or
when its content moves on in the same cycle. An uncorrected or fatal event that finds it full
of a corrected event that does not move on in that cycle replaces it (the corrected event is
lost). Any other event that finds it full is lost. Lost events are counted in
``CNT_OVF.QUEUE_DROP`` and in ``DROP_CNT`` by class.

**Arbitration.** Two round-robin arbiters (``ib_arb_rr``), one over the even and one over the
odd inputs, each move one held event a cycle into a FIFO of ``max(2, Cfg.FaultLogEntries)``
entries (8 in ftl, 4 in channel), as far as it has room: two a cycle when it has room for two,
else one, the halves taking turns. The FIFO gives one event a cycle to the log, every cycle it
holds one; it therefore always has room for one, and every held event moves on within
16 cycles (8 per arbiter, each served at least every second cycle) plus its wait in the FIFO.
Two inputs of different halves (the two AXI timeout units, inputs 11 and 12, are) can each
give an event every cycle for as long as the FIFO absorbs the excess: four each in
consecutive cycles lose nothing in ftl. The arrival time of an event is rebuilt from its 5-bit
stamp when it leaves the FIFO (``TIME`` minus its age modulo 32, exact, as no event waits
more than 16 + 8 + 1 cycles; the stamp has ``clog2(18 + FIFO depth)`` bits).

**Log.** The log holds ``Cfg.FaultLogEntries`` entries, oldest first. An event leaving the
queue is written with its arrival time as its timestamp (``LOG_TIME``), one cycle after it
left, by these rules:

* a corrected event is stored while the log is not full and holds fewer than
  ``Entries - Entries / 2`` corrected entries (4 of 8 in ftl, 2 of 4 in channel); otherwise it
  is lost: the rest of the log is kept for uncorrected and fatal events;
* an uncorrected or fatal event is stored while the log is not full; at a full log it evicts
  the oldest corrected entry (the entries after it move up by one) and is stored at the end;
  it is lost only when every entry is uncorrected or fatal.

Events lost at the log and evicted entries are counted in ``CNT_OVF.LOG_OVF`` and in
``DROP_CNT`` by class. Software reads the oldest entry at ``LOG_INFO``, ``LOG_ADDR``,
``LOG_TIME`` and removes it by writing ``LOG_CTRL.POP``; a pop and a write of a full log in the
same cycle store the new event without eviction. ``LOG_CTRL.CLEAR`` empties the log; an event
written in the same cycle becomes its first entry.

**Counters.** ``CNT_CORR``, ``CNT_UNC`` and ``CNT_FATAL`` count every event that arrives at an
input, in the cycle after its arrival, whether or not it is logged (saturating). For each
class, the events counted are those in the log, those popped or cleared by software, and
those in ``DROP_CNT``. A write of any value clears a counter; an event counted in the cycle of
the clear is lost from that counter.

**First-event record.** The first uncorrected or fatal event to leave the queue after the
power-on reset is copied into ``FIRST_INFO``, ``FIRST_ADDR`` and ``FIRST_TIME`` (the layout of
the log registers) and nothing overwrites it until the next power-on reset: neither a core
reset, ndmreset, a pop, a clear nor a later event. When several arrive within a few cycles,
it is the one the queue gives first.

**Arrival effects.** In the cycle an event is presented on an input (before the queue, so a
lost event has them too):

* a fatal event sets ``fault_fatal_o``;
* an event of a class enabled in ``SAFE_EN`` sets ``safe_state_o``;
* an event requests the NMI when (uncorrected and ``NMI_EN.UNC``) or (fatal and
  ``NMI_EN.FATAL``) or (corrected and ``NMI_EN.CORR``) or (an uncorrected event of the
  windowed watchdog and ``NMI_EN.WDT``);
* a bite of the windowed watchdog escalates (below).

``fault_fatal_o`` and ``safe_state_o`` are registers, set one cycle after the arrival; they
stay set until the power-on reset. ``fault_o`` is a register, high from the cycle after the
log's first entry was written while the log holds an entry.

NMI and escalation
------------------

**NMI.** ``fault_nmi`` reaches the core on its own input ``fault_nmi_i``, beside ``nmi_i``. It
is a level: high from the cycle after an NMI request until software acknowledges it by
writing ``NMI_ACK`` with bit 0 set. The acknowledge acts in the cycle of its request, so
``fault_nmi`` is low from the cycle of the response on, and a read of the collector after the
write (the handler's last access before ``mnret``) sees it low; a request in the cycle of the
acknowledge keeps it high. Requests while it is high add nothing: the handler reads the log
(``STATUS.LOG_COUNT``) before it acknowledges. At reset ``NMI_EN`` = UNC | FATAL | WDT: the NMI
on uncorrected and fatal events is on. Software may mask UNC and FATAL (write 0); a write of 1
does not set them again before the next core reset. CORR and WDT are plain enables.

**Escalation timer.** With ``ESC_CTRL.TMR_EN`` (0 at reset, so that nothing escalates while
the host loads the TCMs) a timer counts the cycles ``fault_nmi`` stays high, except the cycles
the debug module halts the core; when it reaches ``ESC_TIMEOUT`` (24 bits; 65,536 at reset) it
escalates, once per NMI (``STATUS.ESC_RUN`` is high while it counts). An acknowledge stops and
clears it.

**Class thresholds.** ``CLASS_THRESH`` holds an 8-bit threshold per class (0 off): while
``CNT_<class>`` is at or above it, the collector escalates (the compare is registered: one
cycle after the counter got there). A threshold written below the present count escalates at
once; clearing the counter ends it.

**Escalation.** The escalation timer, a class threshold, a bite of the windowed watchdog and
a write of ``RST_REQ`` with bit 31 set (software) each escalate: ``safe_state_o`` is set, the
cause bit is set in ``RST_REQ.CAUSE`` (sticky until the power-on reset, a write of 1 clears
it), and with ``ESC_CTRL.RST_EN`` (1 at reset) the reset request ``rst_req_o`` rises in the
next cycle. ``rst_req_o`` is a register on the power-on reset; it falls at the first edge
after the core reset's edge (which comes three to four cycles after ``rst_ni`` falls; the
collector sees that edge through ``core_run``, below), so an SoC may drive ``rst_ni`` from it
directly and gets a pulse of at least five cycles. The SoC decides what the
request resets; the collector keeps its records across a core reset (below).

Reset domains
-------------

* Power-on reset (``por_rst_ni``, as the TCMs): the event queue, the log, ``CNT_*``,
  ``CNT_OVF``, ``DROP_CNT``, the first-event record, ``TIME``, ``RST_REQ`` (cause and
  ``rst_req_o``), ``fault_fatal_o`` and ``safe_state_o``. A core reset or the debug module's
  ndmreset keeps them; events of the TCMs (on the power-on reset as well) that arrive while
  the core is in reset are logged and counted.
* Core reset: the registers of ``ib_fault_regs`` (every configuration register and the locks
  return to their reset values), ``fault_nmi`` and the escalation timer (a core reset
  withdraws the NMI: the rebooted firmware reads the log and the records), the retire
  watchdog and the core side of the windowed watchdog; the windowed watchdog's own domain as
  well (below).
* The system-register target answers every access in the next cycle and never waits, in any
  state of the collector: a debugger reads the log and the records through the debug module's
  system-bus access once the core is halted, after a hang and after a core reset. That access
  goes through the core's load-store unit, which takes it only while the core is halted
  (``doc/debug.rst``); every bus access of the core ends within its timeout, so the core can
  be halted after a hang unless a limit was set to 0. A core that cannot be halted is reset
  with ndmreset (and halt-on-reset): the records are kept and read then.
* The core reset asserts and releases at a rising edge of ``clk_i`` (``u_core_rst_sync``,
  ``doc/integration.rst``, "Clocking and reset sequence"), three to four cycles after
  ``rst_ni`` falls or ``ndmreset`` rises; nothing of the power-on domain is reset by it. A
  register write or a configuration pulse answered or given before that edge takes effect
  whole; one not yet taken at that edge is not done at all. At that edge the registers return
  to their reset values and the core units' events stop.
* The power-on half takes nothing from a core-reset flop while the core is in reset: the
  synchronizer's ``run_o`` (``core_run`` in ``ib_top``, the collector's ``core_run_i``), a flop
  output on the power-on reset pin, falls at the same edge as the core reset and rises at
  the edge of its release. While it is low, the events of the core-reset sources (inputs 8, 9,
  10, 13, 14 and 15) are taken as no event, the log and counter commands as idle, the
  registers that reach the power-on half (``SAFE_EN``, ``SAFE_FORCE``, the ``RST_REQ`` causes
  and clears) as their reset values, and ``rst_req_o`` falls. The edge on which the core's
  flops are cleared still samples them before the clear (a timed path), so an event or a
  command of the core's last cycle before the reset is taken whole; from the next edge on the
  mask holds, so no clear of a core flop (its reset-to-output arc, not timed by the flow)
  reaches a register of the power-on half. The events of the TCMs and the AXI master adapters
  (inputs 0 to 7, 11 and 12; power-on units) are taken throughout.

Timeouts
--------

AXI master adapters
~~~~~~~~~~~~~~~~~~~

Each master has one adapter (``ib_axi_timeout``: ``ib_axi_timeout_rd`` for AR and R,
``ib_axi_timeout_wr`` for AW, W and B on the data master, with its cache-side W order and
refusal register in ``ib_axi_timeout_wr_cache_w`` and its port-side W order and padding in
``ib_axi_timeout_wr_port_w``) between the cache and the pins. It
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
   beats through another (AWVALID does not wait for WVALID and the reverse), and R and B come
   from the pins through a skid buffer each: ``arvalid``, ``awvalid``, ``wvalid``, ``rready``,
   ``bready`` and every payload pin are flops, and no path runs from a pin to the cache in the
   same cycle. Each direction adds one cycle of latency and keeps one beat a cycle.

   **Two W orders.** The cache's W beats are taken in the order of the AWs taken from the
   cache, refused ones included; the W beats at the pins follow the order of the AWs sent to
   the pins (a refused write and one with a missing-response injection never reach them). A
   live write's beat passes from the cache to the pins when that write heads both orders. The
   beats of a refused, expired or absorbed write are taken from the cache and dropped at once,
   and the beats of an expired or orphaned burst that the pins still miss (rules 6 and 12) are
   sent at the pins on their own, so no beat owed to the pins ever holds a beat of a write that
   the adapter answers itself: its B comes however long the W channel stalls. A live write
   whose beats queue behind such padding waits like any W beat and expires at its response
   limit (rule 4: none of its beats is presented at the pins).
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
   once, a write has its W beats taken and dropped and one SLVERR B, and a refusal is logged
   unless a refusal report of that master is still waiting to be sent (``ERR_SRC_AXI_READ``/
   ``_WRITE``, syndrome bit 4). Writing 1 to the master's ``AXI_ISO`` bit releases it;
   software does so after resetting the slave behind it.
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
    power-on reset. It sees the core reset (``rst_ni``, ``ndmreset`` or the power-on reset,
    through ``u_core_rst_sync``) as ``core_run_i``, the synchronizer's ``run_o``: a flop on the
    power-on reset pin that falls at the edge on which the cache's flops are cleared and rises
    at the edge of their release. While it is low, the cache's request is masked to idle and the
    configuration inputs from the collector's registers to their reset values (``AXI_TMO_*`` and
    ``AXI_HS_TMO`` 1024, no release or clear pulse, no armed injection) before any register, so
    the adapter samples the cache and the registers up to the edge that clears them and never
    their clear. While the core is in reset the adapter takes no request from the cache and
    gives no response to it, and every slot becomes orphaned: the addresses and W beats already
    presented stay presented until accepted, the W beats of every open write burst that the
    cache had not given are sent with WSTRB = 0 (nothing is written; the write is logged after
    the reset as a fatal ``ERR_SRC_AXI_WRITE`` event with syndrome bit 6, its address and pin
    ID), and the responses of orphaned slots are dropped. An orphaned slot keeps its pin ID busy
    (rule 2) until its response ends, or until it expires (then it is quarantined and logged as
    a timeout). Reports wait while the core is in reset and are sent from its release on. Reads
    stay at most ``Cfg.AxiMaxReads`` outstanding at the pins across any number of resets, as the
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
``ready`` is high; that cycle completes it with ``rdata`` and ``err``. The pins are driven
from registers of the unit: in the cycle a request starts, the unit copies it, and the copy is
on the pins from the next cycle. ``pp_addr_o``, ``pp_be_o`` and ``pp_wdata_o`` come from the
copy; ``pp_rd_o`` and ``pp_wr_o`` from their registers, gated by ``pp_ready_i`` (one gate) so
that the request is gone in the cycle of the pins' ready. No pin follows the load-store unit's
side in the same cycle, so the only path from an input to an output is ``pp_ready_i`` to
``pp_rd_o``/``pp_wr_o``. The pins' ``ready``, ``rdata`` and ``err`` reach the load-store unit in
the cycle they arrive. The copy costs one cycle per access: a request answered in the cycle
after it reached the pins (the single-cycle case at the pins) completes toward the load-store
unit two cycles after its start. Rules:

1. A request starts in the first cycle ``rd`` or ``wr`` is high while no request is in
   progress (cycle *S*); the cycle that completes a request ends it; ``rd``/``wr`` in that
   cycle belong to the completed request, and the next request starts one cycle later at the
   earliest. Unless it is injected or held back by rule 3, the request is on the pins from
   cycle *P* = *S* + 1.
2. The counter holds the number of cycles since *P* (0 in cycle *P*, *k* in cycle *P* + *k*,
   counted from *S* + 1 also for a request that has not reached the pins); the limit is
   ``PP_TMO`` (16 bits, 0 disables). A request completes from the pins when ``pp_ready_i`` is
   high in a cycle after its first cycle on the pins (``pp_ready_i`` in that first cycle is
   ignored). When the counter equals the limit in a cycle without that answer, the unit
   completes the request toward the load-store unit in that cycle with ``ready`` = 1,
   ``err`` = 1, ``rdata`` = 0: a request started in cycle *S* is completed in cycle
   *S* + 1 + ``PP_TMO`` at the latest, having been on the pins for ``PP_TMO`` cycles.
   Same-cycle rule: ``pp_ready_i`` in the limit cycle wins and completes the request normally.
3. After a timeout the pins keep the request (the unit's copy) until ``pp_ready_i``; that
   answer is dropped. A new request of the load-store unit meanwhile does not reach the
   pins: it waits and counts toward its own limit, is copied in the cycle of the late answer
   and so reaches the pins in the cycle after it, or is completed with ``err`` at its limit.
4. An error answer (``pp_err_i`` with ``pp_ready_i``) is passed on and logged (syndrome 2).
   Every timeout is logged (syndrome 1). The event leaves the unit from a register, in the
   cycle after the completion; ``fault_nmi`` rises one cycle later. A late answer after a
   timeout is not logged.
5. **Injection** (``INJ_PP``: 0 none, 1 error, 2 timeout; 3 is not taken and acts as 0).
   The next request that starts takes the armed mode (the field reads 0 from the next cycle)
   and does not reach the pins. With
   error it completes one cycle after its start with ``err``; with timeout it completes at its
   limit (cycle *S* + 1 + ``PP_TMO``) with ``err`` (with the limit 0: never). Both are logged
   with syndrome bit 2.

Retire watchdog
~~~~~~~~~~~~~~~

The counter counts cycles in which no instruction retires (no ``valid`` record, trap records
included, on the retire port) while the core is awake: not waiting in ``wfi``
(``core_sleep``) and with ``fetch_enable_i`` high. A retirement, sleep or ``fetch_enable_i``
low resets it to 0. While the debug module halts the core (``dbg_halted`` of the core) the
counter holds its value and the watchdog does not fire; it goes on counting after the resume.
After ``RWDT_LIMIT`` such cycles in a row (24 bits, 0 disables; reset value 0) the next one
fires: the watchdog sends one fatal event with the PC of the last retired instruction (0 if
none since reset), on its output one cycle later, and then stays silent until the next
retirement. The reset value 0 keeps the watchdog off while the host loads the TCMs.

Windowed watchdog
~~~~~~~~~~~~~~~~~

The watchdog counts ``wdt_clk_i`` cycles (50 MHz) in its own domain. Its configuration
(``WDT_CTRL.EN``, ``WDT_TIMEOUT``, ``WDT_WINDOW``, ``WDT_BARK``) is written in the core domain
and sent whole through an ``ib_sync_handshake`` each time one of them changes (a change during
a crossing is sent after it; ``WDT_STATUS.CFG_BUSY`` is high meanwhile). Refreshes cross
through a second ``ib_sync_handshake``; refreshes that arrive while one is crossing merge into
one (a wrong key among them wins). Events come back through a third one.

* **Resets.** Both sides of the three crossings are reset by the core reset and by the
  watchdog reset (``wdt_rst_ni``) together, each side through its own ``ib_rst_sync``: a reset
  of either domain alone stops the watchdog (counter, bark and bite state), drops the words
  crossing, and the core side offers the configuration registers again once both sides are
  out of reset. After a core reset the registers are at their reset values (``EN`` = 0), so
  the watchdog stays off and reports nothing; after a watchdog reset alone it runs again with
  the configuration of the registers, counting from 0. ``WDT_STATUS.ENABLED`` shows the
  watchdog domain's state.
* **Enable.** The counter runs while the received ``EN`` is 1. A configuration that turns
  ``EN`` on or off restarts the counter and clears the bark and bite state; one that keeps
  ``EN`` takes effect at once without restarting it.
* **Refresh.** Software writes ``WDT_REFRESH`` = 0x5555_AAAA and then 0xAAAA_5555 (other
  registers may be written in between). The second key sends a refresh. A write of any other
  value, of the second key without the first, or of the first key twice, sends a wrong-key
  refresh. While disabled or after a bite, refreshes are ignored.
* **Window.** A refresh with the counter at or above ``WDT_WINDOW`` (and no bite yet) is
  valid: the counter restarts at 0 and the bark state clears. A refresh with the counter below
  ``WDT_WINDOW`` (early) or with a wrong key is reported (uncorrected event, syndrome bit 1 or
  2) and does not restart the counter: a program that refreshes at the wrong time still gets
  the bite.
* **Bark.** When the counter reaches ``WDT_BARK`` (0: no bark) below ``WDT_TIMEOUT``, once per
  refresh period: an uncorrected event (syndrome bit 0), which requests the NMI by
  ``NMI_EN.WDT`` (or ``NMI_EN.UNC``); ``WDT_STATUS.BARKED`` is set.
* **Bite.** When the counter reaches ``WDT_TIMEOUT``: a fatal event (syndrome bits 0 and 3),
  which escalates (safe state whatever ``SAFE_EN``, ``RST_REQ.CAUSE`` bit 12, reset request
  with ``ESC_CTRL.RST_EN``) and requests the NMI by ``NMI_EN.FATAL``. The counter then stops
  (``WDT_STATUS.BITTEN``) until ``EN`` is turned off and on or a reset. A valid refresh in the
  cycle the counter reaches a threshold wins.
* **Lock.** ``WDT_LOCK`` (write 1, until the core reset) and ``CTRL.LOCK`` make the four
  configuration registers refuse writes.
* Latency: an event reaches the collector's input about two to four ``clk_i`` cycles after the
  handshake request in the watchdog domain; a refresh reaches the watchdog about two to three
  ``wdt_clk_i`` cycles after the second key was written.

Error injection into the memories
---------------------------------

``INJ_MEM_CTRL.ARM`` drives ``armed`` on the ``ib_err_inject_t`` output of the target chosen
by ``INJ_MEM_CTRL.TARGET`` (0 ITCM, 1 DTCM, 2 I-cache data, 3 I-cache tag, 4 D-cache data, 5
D-cache tag; 6 and 7 reach nothing) with ``addr`` = ``INJ_MEM_ADDR``, ``on_write`` =
``INJ_MEM_CTRL.ON_WRITE`` and ``mask`` = bit ``INJ_MEM_BITS.BIT0`` set, plus bit
``INJ_MEM_BITS.BIT1`` when ``INJ_MEM_CTRL.TWO`` is set (an index above 38 sets no bit; the
mask is a register, written with ``INJ_MEM_CTRL`` or ``INJ_MEM_BITS``, so that the memories'
injected accesses start from a flop). The other outputs are not armed. The target's ``done`` pulse clears ``ARM`` in the next cycle;
writing ``ARM`` = 0 disarms. The memory then flips those bits of the stored codeword of the
next access of that kind to the word (``doc/architecture.rst``, ``ib_err_inject_t``); the
resulting corrected or uncorrected error is reported by the memory as usual. A target that is
not built never answers ``done``. The TCMs take the injection into any access of the word
(``doc/tcm.rst``, *Error injection*): on read, the next read sees the flipped codeword and
the stored one is unchanged; on write, the next full-word or read-modify-write write stores
it flipped.

Register map
------------

The registers, their fields, reset values and reset domains are listed in
``doc/registers.rst``, "Fault-collector registers". Every access is a 32-bit word access in
M-mode; ``err`` (a precise load or store access fault) for a U-mode access, an offset not
listed, a write with byte enables other than 1111, a write to an RO register, a write to a
lockable register while ``CTRL.LOCK`` is set and a write to a windowed-watchdog register while
``WDT_LOCK`` is set. Reads have no side effect; WO registers read 0. A register write takes
effect in the cycle after the request (with the response); ``NMI_ACK`` acts in the request
cycle. ``INJ_AXI`` and ``INJ_PP`` written while a field is armed replace it. A read of
``WDT_STATUS`` shows the watchdog domain two to three cycles late.

Software
--------

``sw/include/ib_fault.h`` gives the offsets and fields and the driver calls
``ib_fault_log_pop``, ``ib_fault_first``, ``ib_fault_nmi_ack``, ``ib_fault_wdt_start``,
``ib_fault_wdt_refresh`` and ``ib_fault_lock`` (inline functions). An NMI handler reads the log
(``ib_fault_log_pop`` until it returns 0), then calls ``ib_fault_nmi_ack`` and reads a
collector register before ``mnret``, so that the level is low when ``mnret`` retires.

Integration
-----------

In ``ib_top`` the timeout units sit between the caches' AXI masters and the ``iaxi_`` and
``daxi_`` ports, and between the core's peripheral port and the ``pp_`` pins. The collector runs
on the synchronized power-on reset and core reset (``u_por_rst_sync``, ``u_core_rst_sync``) and
masks its power-on half's inputs from the core-reset flops with the synchronizer's ``run_o``
("Reset domains"), takes the core's ``dbg_halted_o`` (retire watchdog and escalation timer) and
drives ``fault_o``, ``fault_fatal_o``, ``safe_state_o``, the output pin ``rst_req_o`` (the reset
request: the SoC asserts the core reset ``rst_ni``, or a wider reset, from it) and the core's
``fault_nmi_i``, independent of ``nmi_i``.

Area
----

Measured with a quick Yosys synthesis of the unit alone (``ib_fault`` with
``ib_pkg::IbCfgChannel``, its inputs free): ``read_slang --ignore-assertions -D SYNTHESIS``,
``synth -flatten``, ``dfflibmap`` and ``abc`` with the ASAP7 RVT typical-corner Liberty files
(simple, AO, OA, INVBUF and SEQ cells), counting the cells of ``stat``. This is not the
layout flow's figure (the flow's channel run with kept hierarchy gave 9,856 cells for the unit
before this change); the same script on the unit before this change gives 8,941 cells with
2,037 flops, and on the present unit 11,926 cells with 2,623 flops. By block (each
synthesized alone the same way): event queue 6,670 (1,305 flops: 16 holding registers of 62
bits, the event and its 5-bit stamp, and the 4-entry FIFO), log, record and counters 2,532,
registers 1,967, windowed watchdog 1,192, retire watchdog 358, NMI and escalation 289.

What sets the size: ASAP7 has no flop with an enable, so a stored bit costs about four cells
(the flop, its hold multiplexer and the select). The holding registers are one per input (16
in every configuration: every source exists in channel too) and hold every field of
``ib_err_event_t``; the log and the FIFO are ``Cfg.FaultLogEntries`` entries (4 in channel, 8
in ftl). The increase over the earlier unit is the FIFO and the second arbiter (the two-a-cycle
path that keeps the timeout units' bursts), the arrival stamps, the first-event record, the
per-class drop counters, the escalation timer and thresholds, and the bark threshold; the
earlier pipeline register is gone. Not done: a holding register per input sized to the fields
that its source sends (the TCM ports send no ID, way or master bit, the timeout units no way or
byte enables), about 90 bits or some 350 cells in all, which would tie the collector to what
each source of another unit sends.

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
  core reset logged as fatal once the reset has ended). While ``core_run_i`` is low the cache
  side drives random bits on every field of its request (valid bits included), and none may
  be taken. Seed 1 counted 14272 transactions, 5902 timeouts, 34 beats offered exactly at the
  limit, 8957 padded beats, 4223 refused requests and 47 writes cut by a core reset; seeds 2
  to 8 also pass. ``tb_fault_axi_i`` runs the same bench on the instruction-master variant
  (``HasWrite`` = 0, read channels only): 6720 reads, 2609 timeouts, 36 beats at the limit,
  3752 refused; seeds 2 and 3 also pass. Both run with 64-bit data
  (ftl); the 32-bit variant of channel is elaborated by ``make lint`` and ``make elab`` and
  runs at the top level.
* ``tb_fault_axi_wdead``: the data-master adapter (ftl) with a W channel that stops
  accepting (``AXI_HS_TMO`` = 80, ``AXI_TMO_D`` = 300), directed. The port takes a
  write-back's AW and then holds WREADY low: checked are the SLVERR B of the expired burst,
  its timeout event (syndrome bits 5 and 6), ``ISO`` and ``HELD``; then, with the burst's
  padding still owed to the pins, a one-beat store, a four-beat burst and another store are
  each refused with one SLVERR B within 48 to 96 cycles, the first refusal logged (syndrome
  bit 4 and its address), a load refused with SLVERR, and no AW of theirs at the pins. When
  the port takes W again, every burst at the pins has AxLEN + 1 beats with WLAST on the last
  (the missing ones with WSTRB = 0), the late B is dropped and counted in ``LATE``, and after
  the release a write and a read complete with OKAY. Also a write taken behind the dead burst
  before the isolation (it expires at its response limit, then a refusal behind it is
  answered) and a core reset of the cache side while the padding is owed (the stores and the
  load after it are refused and answered). Seed 1 ran 932 cycles (7 AWs, 24 W beats of which
  8 padded at the pins); seeds 2 and 3 also pass.
* ``tb_fault_log``: ``ib_fault`` through its register port: reset values of every register,
  access errors, the configuration outputs, one event (the NMI level one cycle after it, held
  until ``NMI_ACK``; ``fault_o``, ``FIRST_*``, pop), an event on all 14 inputs in one cycle
  (the log keeps uncorrected entries only, the corrected ones count in ``DROP_CNT``, every
  entry matches a sent event), a 40-cycle flood (counted = sent, ``LOG_OVF`` + ``QUEUE_DROP``
  and ``DROP_CNT`` = sent - entries), two consecutive events of one source, fatal events and
  the sticky outputs (kept by a core reset, cleared by the power-on reset), a core reset with
  events in flight (an event of a core-reset source in the cycle before it counted; random
  events of the core-reset sources while it holds not taken; a TCM event in it counted),
  ``SAFE_EN``,
  ``NMI_EN`` (the one-way mask of UNC and FATAL, an acknowledge in the cycle of a new
  request), the memory, AXI and peripheral injection registers, the lock, and the retire
  watchdog (no event with retirements, none while asleep or with fetch disabled, one fatal
  event with the last PC after a stall).
* ``tb_fault_queue``: a burst of four uncorrected events from each AXI timeout unit in
  consecutive cycles, all eight logged with their arrival times and none dropped; 14 events
  in one cycle, each entry with the time of that cycle; corrected entries held to their share
  and evicted by uncorrected ones in order, a fatal event dropped at a log full of uncorrected
  entries and counted; an uncorrected event replacing a corrected one waiting at its input; a
  60-cycle random flood of all classes (``CNT_*`` = sent per class, logged + ``DROP_CNT`` =
  sent); the first-event record (not a corrected event, the first of an uncorrected and a
  fatal one, ``FIRST_TIME`` its arrival time, kept across a core reset, read only).
* ``tb_fault_esc``: the NMI on uncorrected and fatal events at reset and its one-way mask, the
  escalation timer (an acknowledge in time: nothing; none: safe state and reset request
  ``ESC_TIMEOUT`` to ``ESC_TIMEOUT`` + 3 cycles after the NMI), its pause while halted by
  debug, ``ESC_CTRL.RST_EN`` = 0, the corrected and fatal class thresholds, the software
  request, the reset request falling at the core reset while the cause, the log, the counters
  and ``FIRST_*`` stay, TCM events during a core reset logged, the retire watchdog paused while
  halted.
* ``tb_fault_wdt``: the windowed watchdog at 50 MHz beside a 425 MHz core clock: refreshes in
  the window; the bite without a bark (fatal, safe state, reset request, ``RST_REQ`` cause,
  stopped counter, the request falling at the core reset); bark then bite at their
  thresholds; an early refresh, a wrong key and the first key twice reported without
  restarting the counter; ``SAFE_EN`` = 0 with the bite; ``NMI_EN.WDT``; disable, ``WDT_LOCK``
  and ``CTRL.LOCK``; a core reset alone at 24 points from before the bark to after the bite
  (the watchdog off, ``WDT_CTRL`` and ``WDT_STATUS`` 0, no event for two timeouts); a watchdog
  reset alone at 12 points (running again with the registers' configuration, the bark at its
  threshold after the reset).
* ``tb_fault_pp``: the peripheral unit: answers after 1, 6, 9, 10 (the limit) and 11 cycles
  on the pins (each completing one cycle later toward the load-store unit),
  error answers, a pins answer that never comes with a request waiting behind it, the late
  answer releasing the waiting request, injected error and timeout, and limit 0.

One-line faults planted in copies of the RTL (none is part of ``make test``) were each caught
by its bench: earlier, the same-cycle rule of the peripheral unit, the reuse of a holding
register in the cycle it is emptied, WSTRB of the padding beats and the ID check of the read
slots; for the queue, the records, the escalation and the watchdogs (``tb_fault_queue``,
``tb_fault_esc``, ``tb_fault_wdt``): one grant a cycle, the timestamp taken at the queue's
output, no eviction, no replacement, no room kept, a two-way ``NMI_EN``, no pause of the
escalation timer, the log on the core reset, an NMI pulse, the retire watchdog reset by a halt,
the reset request kept across the core reset, the watchdog domain on its own reset, no bark, an
early refresh restarting the counter, no ``WDT_LOCK`` and the configuration not sent again
after a reset.

At the top level every existing test of ``make test`` runs with the collector and its
timeout units in ``ib_top``; the environment checks that ``fault_o`` rises only after a TCM
has reported an error event and that ``fault_fatal_o`` and ``safe_state_o`` stay low (no TCM
event is fatal; ``SAFE_EN`` resets to fatal events only). The ECC tests thus drive the TCMs'
events into the collector, but nothing reads the log back at the top level.

The NMI entries of the fault programs (``fault_mailbox.h``, ``fault_nmi.h``,
``fault_rmw_lost.c``, ``NMI_ENTRY_ACK`` of ``nmi_entry.h`` in ``icache_tmo``) acknowledge the
collector's NMI and read it back before ``mnret``; the programs that count no NMI for their
uncorrected events mask ``NMI_EN.UNC`` first (``icache_tmo`` runs its two parts with the NMI
before the two without).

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
response at the pins and decides from rules 4 and 5 whether it times out).
``make bench`` measures ``axi_timeout_nmi_cycles`` (``fault_axi_unit``: from the expiry of
the limit, as the test bench computes it from the pins, to the retirement of the NMI handler's
first instruction) and the campaign's figures (``fault_campaign`` on seed 7).

**Fault campaign** (``fault_campaign.c``, ``ib_test_fault``): random plain loads and stores
over DTCM, ITCM data, Memory, Uncached memory and peripheral words, with a fault every zero to
six accesses, of 27 kinds (29 in ``fault_campaign_icache_1``, which adds the I-cache's two):
single- and double-bit errors in DTCM and ITCM words read by the
core and by the host through the AXI slave port (the test bench's ECC injector; SLVERR on the
slave port for a double-bit word), D-cache data single- and double-bit errors and tag parity
errors on clean lines, I-cache data and tag parity errors in a function fetched from Memory
(``INJ_MEM_*``; ``fault_campaign_icache_1`` only), SLVERR, DECERR and missing responses on uncached loads and on posted stores
(``INJ_AXI`` of the data master, and the data agent's error responses), peripheral error and
timeout injection on loads (``INJ_PP``), the peripheral error word loaded and stored, a
windowed-watchdog bark and a wrong refresh key; then, with the fatal NMI masked,
retire-watchdog expiries (one per 40 faults; an uncached load held past ``RWDT_LIMIT``). For
each fault the program builds the list of its expected entries from what it injected and
from the rules above and ``doc/dcache.rst``: source, class, syndrome (a TCM error's from the
test bench's injector, a D-cache data error's from the code's columns of the injected bits, 1
for a cache parity error, the AXI and peripheral syndromes with their response, injected,
write and not-sent bits), ID (the pin ID the test bench saw at the pins, the D-cache's own ID
for a lost posted store and for a response that was never sent), byte enables (a D-cache
entry carries the access's), master and address (the line's for a tag error); a lost posted
store gives the timeout unit's uncorrected entry and the D-cache's fatal one, a posted store
to the error word the peripheral unit's entry and the load-store unit's. The log is then
emptied: an entry matching no expected one is extra, an expected entry not found is missing,
and lost-fatal when it is uncorrected or fatal; each fails the run. The caches' way is not
checked (the program does not know it). Each lost store's fatal event raises one NMI,
counted. The figures ``fault_campaign_injected``, ``_logged``, ``_silent``, ``_extra``,
``_missing``, ``_lost_fatal`` and ``_hangs`` are printed by the test; ``make bench`` runs
1,000 faults on seed 7 (target at least 1,000 injected, the others 0), CI runs 340 on each of
seeds 1 to 3. Not reached by the campaign (the test bench of ``ib_test_fault`` has no hook for
them): the scrubber's reads, the instruction master's error responses and timeouts, dead
ports (AR, AW and W not accepted) with isolation and release, and injected peripheral stores
(the store monitor expects every retired peripheral store at the pins).
Run (seed of the test bench 1): on ftl ``fault_campaign_1`` to ``_3`` pass (340 faults each)
and the ``make bench`` run on seed 7 gives 1,000 injected, 1,000 logged and 0 silent, extra,
missing, lost-fatal and hangs; on channel the three fail, each only on its D-cache tag
parity injections (no event logged). ``fault_campaign_icache_1`` fails on both: the I-cache's
data parity event has the other word's address, and the run ends in a reference-model
mismatch at the function's first instruction. A copy of ``ib_fault_log`` with the syndrome of
peripheral events, the class of uncorrected D-cache events, the ID of ``ERR_SRC_AXI_READ``
events and the byte enables of fatal events cleared was caught (175 of 340 faults silent,
each figure missed); so was one with DTCM core addresses off by 4 and ``master`` set on AXI
timeouts.

The instruction master's timeouts run at the top level in ``icache_tmo`` (``make bench``:
``iaxi_timeout_nmi_cycles``).

Run on this collector (seed 1): the seven unit benches above pass. At the top level, on ftl and
on channel, ``fault_log``, ``fault_axi``, ``fault_axi_err``, ``fault_axi_err_unit``,
``fault_axi_unit``, ``fault_periph``, ``fault_periph_inj``, ``fault_wdt``, ``fault_ecc_guard``,
``fault_inj_mem``, ``fault_inj_tcm``, ``fault_axi_refill``, ``fault_rmw_lost``,
``fault_load_cycles``, ``nmi_wfi``, ``debug_halts``,
``reset_core_dma``, ``reset_ndm_dma`` and ``icache_tmo`` pass; so do, on both, ``ecc_load``,
``ecc_fetch``, ``ecc_axi``, ``ecc_scrub``, ``dcache_bus_err``, ``periph_err``,
``icache_axi_err``, ``icache_parity``, ``dcache_wb_err``, ``dcache_victim_ue`` and the random
programs with peripheral errors ``random_mem_4``, ``random_traps_4``, ``random_memdma_4``, and
on ftl ``ecc_burst``, ``ecc_race``, ``ecc_stress``, ``dcache_wb_decerr``, ``nmi_fault_store``,
``irq_work_nmi``, ``random_mem_1`` and ``random_dcache_1``. Further top-level tests pass: on
both configurations ``debug_sysbus``, ``debug_reset_core``, ``reset_traffic``,
``icache_reset``, ``dcache_port``, ``nmi_nest``, ``random_dcache_1``; on ftl
``debug_reset_dbg``, ``debug_halts_noamo``, ``debug_stoptime``, ``icache_basic``,
``dcache_device``, ``nmi_csr``, ``irq_work``; on channel ``random_any_1``, ``dtcm_stress``,
``ecc_burst``, ``ecc_race``. ``tb_fault_queue``, ``tb_fault_log``, ``tb_fault_wdt`` and
``tb_fault_esc`` also pass on seeds 2 and 3. The two NMI figures of ``make bench``, run alone:
``axi_timeout_nmi_cycles`` 12 (worst of 16, target at most 16), ``iaxi_timeout_nmi_cycles`` 11
(target at most 16). Not run: the rest of ``make test``, coverage and formal proofs of the
collector's blocks.
