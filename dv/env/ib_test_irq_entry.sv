// ib_test_irq_entry: interrupt and NMI entry measured at the pins while a program's loop keeps
// an access on its bus (doc/integration.rst, "Interrupts"; doc/irq.rst, "Latency"). The program
// (dv/tests/cases/irq_entry.h) sets up source 0 (edge, priority 3, handler in ITCM) or the NMI,
// stores a start word to IB_TB_IRQ_ARM (rounds [15:0], kind [19:16]) and runs its loop; its
// handler counts the entries and returns to the program's end at the last one. The test drives
// irq_i[0] (or nmi_i) itself, one request at a time, high for two cycles. At every core clock
// edge it samples the line as the DUT captures it, the peripheral port, the data master's read
// channels and the retire port. c: the edge that captures the line high; f: the retirement of
// the handler's first instruction (the record after the entry record); latency f - c.
// Kinds 1 (peripheral loads, 27 wait states: the answer 28 cycles after the first cycle on the
// pins), 2 (Device loads, reads answered 40 cycles after AR) and 3 (peripheral loads, nmi_i):
// a round's request comes at a random phase p of an access that begins at the pins (rd rises,
// or a Device AR): the line is raised p cycles after its first cycle, p at most the access's
// length less Margin + 2, so that the next access of the loop (two cycles after the answer at the
// earliest) comes after the controller's offer (four cycles after c, doc/irq.rst) and the
// access in progress at c is the one the entry may wait for. a: the answer of that access (the
// cycle of ready, the R beat). Checked per entry: the access was on the pins at c and answered
// at least Margin cycles after c (premise), the entry came after a, f - a <= AfterAccessBound,
// and no access began at the pins after c up to the entry record (AfterAccessBound: the
// specification's 20 cycles beyond the access). Device reads at the pins
// must equal the Device loads retired (a Device read is never repeated).
// Kind 4 (Uncached loads) and 5 (stores and fence.i): two requests a round. Kind 4: the first at
// a random phase of an Uncached read on the bus, where it abandons the load (premise: most first
// entries come before that read's answer); kind 5: the first a random 0..FenceiGapMax cycles
// into the round (premise: some first entries are taken at the fence.i). The second is raised
// 20 to 70 (kind 4) or 20 to 300 (kind 5) cycles after the retirement of the first handler's
// mret. Every entry must come within the specification's 20 cycles of its request; the count
// above 35 (kind 4) or 36 (kind 5) is printed. All kinds: one entry per request, none else, every
// round run, and the program's own end checks; every retirement is checked by the model.
// +fencei_gap_max=<n> replaces FenceiGapMax. +smc_line=<hex> (kind 5, irq_entry_smc): entries
// at a fence.i already seen retiring are told apart by whether the I-cache's maintenance port
// took an invalidate since the last entry or fence.i retirement (abandoned in the invalidate)
// or not (in the clean, or before it began); the instruction master's reads of that 32-byte
// line while such a handler runs (from the entry to the retirement of its mret) are counted.
// All three are printed; none of either kind of entry, or no such read, fails.
class ib_test_irq_entry extends ib_test_base;
  localparam int unsigned LatencyTarget = 20;
  // Entries behind an access in progress: at most this many cycles after its answer (the
  // target of such entries is 20 cycles plus the access)
  localparam int unsigned AfterAccessBound = LatencyTarget;
  localparam int unsigned UncachedReportBound = 35;
  localparam int unsigned FenceiReportBound = 36;
  localparam int unsigned PulseCycles = 2;
  localparam int unsigned Margin = 6;
  localparam int unsigned PeriphWaitStates = 27;
  localparam int unsigned PeriphAccessCycles = PeriphWaitStates + 1;
  localparam int unsigned DeviceReadCycles = 40;
  localparam bit [31:0] PeriphLoopBase = 32'h4000_0100;
  localparam bit [31:0] DeviceLoopBase = 32'h6000_0100;
  localparam bit [31:0] LoopBytes = 32;
  localparam bit [31:0] DeviceBase = 32'h6000_0000;
  localparam bit [31:0] DeviceBytes = 32'h2000_0000;
  localparam bit [31:0] UncachedBase = 32'hC000_0000;
  localparam bit [31:0] UncachedBytes = 32'h4000_0000;
  localparam bit [31:0] IrqCtrlCause = 32'h8000_000B;
  localparam bit [31:0] NmiCause = 32'h8000_0000;
  localparam bit [31:0] MretRaw = 32'h3020_0073;
  localparam bit [31:0] MnretRaw = 32'h7020_0073;
  localparam bit [31:0] FenceiRaw = 32'h0000_100F;
  localparam int unsigned KindPeriph = 1;
  localparam int unsigned KindDevice = 2;
  localparam int unsigned KindNmi = 3;
  localparam int unsigned KindUncached = 4;
  localparam int unsigned KindFencei = 5;
  localparam int unsigned GapMax = 16;
  localparam int unsigned FenceiGapMax = 600;
  localparam int unsigned SecondMin = 20;
  localparam int unsigned UncachedSecondMax = 70;
  localparam int unsigned FenceiSecondMax = 300;

  // Round states
  localparam int unsigned StIdle = 0;
  localparam int unsigned StGap = 1;
  localparam int unsigned StWaitAccess = 2;
  localparam int unsigned StPhase = 3;
  localparam int unsigned StWaitEntry = 4;
  localparam int unsigned StWaitReturn = 5;
  localparam int unsigned StSecondDelay = 6;
  localparam int unsigned StDone = 7;

  typedef struct {
    int unsigned     round;
    bit              second;
    longint unsigned raised;      // cycle the line was driven high
    longint unsigned captured;    // edge that captured it high (0: not yet)
    int              access;      // access in progress at the capture (-1: none)
    longint unsigned entry;       // cycle of the entry record (0: not yet)
    bit [31:0]       mepc;
    int              latency;     // f - c (-1: not measured)
    int              after;       // f - a (-1: no access answered before the entry)
    bit              abandoned;   // the access in progress had not answered at the entry
    int unsigned     late_accesses;  // accesses begun at the pins after c up to the entry
  } req_t;

  typedef struct {
    longint unsigned start;       // first cycle on the pins (AR handshake)
    longint unsigned answer;      // answer (ready, last R beat); 0: not yet
    bit [3:0]        id;
  } access_t;

  longint unsigned now;
  int unsigned     kind;
  int unsigned     rounds;
  int unsigned     round;
  int unsigned     state;
  int unsigned     count_left;    // gap, phase or second-request delay
  req_t            reqs[$];
  access_t         accs[$];
  int              pp_cur;        // peripheral access on the pins (-1: none)
  int              rd_open[$];    // data-master reads of the watched window, not answered
  int              awaiting;      // request whose handler's first instruction is awaited
  int              phase_access;  // the access whose phase the next request is raised at
  int unsigned     high_left;
  int unsigned     entries;
  int unsigned     entries_unmatched;
  int unsigned     premise_misses;
  string           premise_msg;
  bit              fencei_pc[bit [31:0]];
  bit              smc_watch;     // +smc_line given
  bit [31:0]       smc_line;
  bit              smc_in_handler;  // a handler entered at a fence.i runs
  bit              smc_ic_taken;  // an I-cache invalidate accepted since the last entry
  int unsigned     smc_in_clean;  // entries at a fence.i before its invalidate was accepted
  int unsigned     smc_in_inval;  // entries at a fence.i after its invalidate was accepted
  int unsigned     fencei_gap_max;
  int unsigned     smc_entries;   // entries at a fence.i already seen retiring
  int unsigned     smc_refills;   // reads of smc_line in those handlers
  longint unsigned dev_reads;
  longint unsigned dev_loads;

  function new(ib_env env);
    super.new(env);
    now = 0;
    kind = 0;
    rounds = 0;
    round = 0;
    state = StIdle;
    count_left = 0;
    pp_cur = -1;
    awaiting = -1;
    phase_access = -1;
    high_left = 0;
    entries = 0;
    entries_unmatched = 0;
    premise_misses = 0;
    premise_msg = "";
    dev_reads = 0;
    dev_loads = 0;
    smc_watch = 1'b0;
    smc_line = '0;
    smc_in_handler = 1'b0;
    smc_ic_taken = 1'b0;
    smc_in_clean = 0;
    smc_in_inval = 0;
    fencei_gap_max = FenceiGapMax;
    smc_entries = 0;
    smc_refills = 0;
  endfunction

  virtual task run();
    bit ok;
    smc_watch = 1'($value$plusargs("smc_line=%h", smc_line));
    void'($value$plusargs("fencei_gap_max=%d", fencei_gap_max));
    // The loops' windows: 27 wait states on every access of the eight peripheral words,
    // Device reads of the eight Device words answered 40 cycles after their AR.
    env.periph.slow_base = PeriphLoopBase;
    env.periph.slow_bytes = LoopBytes;
    env.periph.slow_wait = PeriphWaitStates;
    env.dmem.inject(DeviceLoopBase, LoopBytes, ib_axi_mem_agent::InjLate, 0, DeviceReadCycles,
                    ib_axi_mem_agent::DirRead);
    start_program(ok);
    if (ok) begin
      drive_until_end();
      env.irq.set_irq(0, 1'b0);
      env.irq.set_nmi(1'b0);
    end
    memory_check();
    check_end();
    if (ok) check_entries();
    report();
  endtask

  function bit loads_kind();
    return kind == KindPeriph || kind == KindDevice || kind == KindNmi;
  endfunction

  function bit two_requests();
    return kind == KindUncached || kind == KindFencei;
  endfunction

  function bit in_window(bit [31:0] addr, bit [31:0] base, bit [31:0] bytes);
    return addr >= base && addr - base < bytes;
  endfunction

  // The data-master window whose reads are tracked: Device (kind 2) or Uncached (kind 4).
  function bit read_watched(bit [31:0] addr);
    if (kind == KindDevice) return in_window(addr, DeviceBase, DeviceBytes);
    if (kind == KindUncached) return in_window(addr, UncachedBase, UncachedBytes);
    return 1'b0;
  endfunction

  // The index of an access whose first cycle on the pins is this edge, or -1.
  function int watch_bus();
    int started;
    bit pp_req;
    started = -1;
    pp_req = env.periph.vif.cb.rd || env.periph.vif.cb.wr;
    // Peripheral port: the request is on the pins from its first cycle until the answer
    // cycle, in which rd and wr are gated off by ready.
    if (pp_cur >= 0 && !pp_req) begin
      accs[pp_cur].answer = now;
      pp_cur = -1;
    end else if (pp_cur < 0 && pp_req) begin
      access_t a;
      a.start = now;
      a.answer = 0;
      a.id = '0;
      accs.push_back(a);
      pp_cur = accs.size() - 1;
      if (kind == KindPeriph || kind == KindNmi) started = pp_cur;
    end
    // Data master: the last R beat of a read answers the oldest open read of its ID.
    if (env.dmem.vif.mon_cb.rvalid && env.dmem.vif.mon_cb.rready && env.dmem.vif.mon_cb.rlast) begin
      foreach (rd_open[i]) begin
        if (accs[rd_open[i]].id == 4'(env.dmem.vif.mon_cb.rid)) begin
          accs[rd_open[i]].answer = now;
          rd_open.delete(i);
          break;
        end
      end
    end
    if (env.probe.cb.daxi_ar_hs) begin
      if (in_window(env.probe.cb.daxi_araddr, DeviceBase, DeviceBytes)) dev_reads++;
      if (read_watched(env.probe.cb.daxi_araddr)) begin
        access_t a;
        a.start = now;
        a.answer = 0;
        a.id = env.probe.cb.daxi_arid;
        accs.push_back(a);
        rd_open.push_back(accs.size() - 1);
        started = accs.size() - 1;
      end
    end
    return started;
  endfunction

  // The access on the pins at this edge: the peripheral one, or the oldest open read.
  function int access_now();
    if (kind == KindPeriph || kind == KindNmi) return pp_cur;
    if (rd_open.size() > 0) return rd_open[0];
    return -1;
  endfunction

  function void premise(string msg);
    premise_misses++;
    if (premise_msg == "") premise_msg = msg;
  endfunction

  virtual task drive_and_watch();
    while (!stop) begin
      ib_if_pkg::ib_retire_t [1:0] r;
      int started;
      bit line;
      @(env.probe.cb);
      now++;
      take_start();
      started = watch_bus();
      r = env.probe.cb.retire;
      line = (kind == KindNmi) ? env.probe.cb.nmi : env.probe.cb.irq[0];
      // Accesses begun after a request's capture, up to its entry.
      if (started >= 0 && reqs.size() > 0) begin
        if (reqs[$].captured != 0 && reqs[$].entry == 0) reqs[$].late_accesses++;
      end
      if (reqs.size() > 0 && reqs[$].captured == 0 && line) capture(reqs.size() - 1);
      check_answers();
      for (int s = 0; s < 2; s++) begin
        if (r[s].valid) watch_record(r[s]);
      end
      watch_refill();
      step_round(started);
      drive_line();
    end
  endtask

  function void take_start();
    while (env.scoreboard.irq_arm_cycle.size() > 0) begin
      bit [31:0] v;
      void'(env.scoreboard.irq_arm_cycle.pop_front());
      v = env.scoreboard.irq_arm_value.pop_front();
      if (state != StIdle) begin
        fail($sformatf("a second start word 0x%08x", v));
        continue;
      end
      kind = 32'(v[19:16]);
      rounds = 32'(v[15:0]);
      if (kind < KindPeriph || kind > KindFencei || rounds == 0) begin
        fail($sformatf("start word 0x%08x: no such kind, or no round", v));
        state = StDone;
        continue;
      end
      start_gap();
    end
  endfunction

  // The access in progress at the capture: for a request raised at a phase of an access, that
  // access, which must still be on the pins; else the oldest access on the pins, if any.
  function void capture(int i);
    int a;
    reqs[i].captured = now;
    if (loads_kind() || (kind == KindUncached && !reqs[i].second)) begin
      a = phase_access;
      if (a < 0 || accs[a].answer != 0) begin
        premise($sformatf("request %0d captured at %0d after its access had answered", i, now));
      end
    end else begin
      a = access_now();
    end
    reqs[i].access = a;
  endfunction

  // A request's access answered: the capture must have come at least Margin cycles before.
  function void check_answers();
    if (reqs.size() == 0) return;
    if (reqs[$].access < 0 || reqs[$].captured == 0) return;
    if (accs[reqs[$].access].answer != now) return;
    if (!loads_kind() && !(kind == KindUncached && !reqs[$].second)) return;
    if (now - reqs[$].captured < longint'(Margin)) begin
      premise($sformatf(
              "request %0d captured at %0d, %0d cycles before the answer of its access (at %0d)",
              reqs.size() - 1,
              reqs[$].captured,
              now - reqs[$].captured,
              now
              ));
    end
  endfunction

  function void watch_record(ib_if_pkg::ib_retire_t r);
    bit [31:0] cause;
    cause = (kind == KindNmi) ? NmiCause : IrqCtrlCause;
    if (!r.irq && !r.trap && r.mem_valid && !r.mem_we && in_window(
        r.mem_addr, DeviceBase, DeviceBytes
      )) begin
      dev_loads++;
    end
    if (r.irq) begin
      if (r.cause != cause) return;
      entries++;
      if (smc_watch && fencei_pc.exists(r.pc)) begin
        smc_entries++;
        smc_in_handler = 1'b1;
        if (smc_ic_taken) smc_in_inval++;
        else smc_in_clean++;
      end
      smc_ic_taken = 1'b0;
      if (reqs.size() == 0 || reqs[$].captured == 0 || reqs[$].entry != 0) begin
        entries_unmatched++;
        awaiting = -1;
        return;
      end
      reqs[$].entry = now;
      reqs[$].mepc = r.pc;
      if (reqs[$].access >= 0) begin
        reqs[$].abandoned = accs[reqs[$].access].answer == 0;
      end
      awaiting = reqs.size() - 1;
      return;
    end
    if (awaiting >= 0) begin
      req_t q;
      q = reqs[awaiting];
      q.latency = int'(now - q.captured);
      if (q.access >= 0 && !q.abandoned) q.after = int'(now - accs[q.access].answer);
      reqs[awaiting] = q;
      print_req(awaiting);
      awaiting = -1;
      if (state == StWaitEntry) state = StWaitReturn;
    end
    if (r.trap || r.rvc) return;
    if (r.raw == FenceiRaw) begin
      fencei_pc[r.pc] = 1'b1;
      smc_ic_taken = 1'b0;
    end
    if (r.raw == MretRaw || r.raw == MnretRaw) begin
      smc_in_handler = 1'b0;
      if (state == StWaitReturn) returned();
    end
  endfunction

  // A read of the watched line on the instruction master inside a handler entered at a fence.i.
  function void watch_refill();
    if (env.probe.cb.ic_maint_valid && env.probe.cb.ic_maint_ready) smc_ic_taken = 1'b1;
    if (!smc_watch || !smc_in_handler) return;
    if (!env.imem.vif.mon_cb.arvalid || !env.imem.vif.mon_cb.arready) return;
    if (env.imem.vif.mon_cb.araddr[31:5] == smc_line[31:5]) smc_refills++;
  endfunction

  function void print_req(int i);
    string what;
    string second;
    string abandoned;
    second = "";
    abandoned = "";
    if (reqs[i].second) second = ", second";
    if (reqs[i].abandoned) abandoned = " (abandoned)";
    what = $sformatf(
      "request %0d (round %0d%s): raised %0d, captured %0d",
      i,
      reqs[i].round,
      second,
      reqs[i].raised,
      reqs[i].captured
    );
    $display("ib_tb: %s, entry %0d at 0x%08x, latency %0d, after the answer %0d%s, late %0d", what,
             reqs[i].entry, reqs[i].mepc, reqs[i].latency, reqs[i].after, abandoned,
             reqs[i].late_accesses);
  endfunction

  // The handler of the last request returned.
  function void returned();
    if (two_requests() && !reqs[$].second) begin
      count_left = $urandom_range(kind == KindUncached ? UncachedSecondMax : FenceiSecondMax,
                                  SecondMin);
      state = StSecondDelay;
      return;
    end
    round++;
    if (round == rounds) begin
      state = StDone;
      return;
    end
    start_gap();
  endfunction

  function void start_gap();
    count_left = $urandom_range(kind == KindFencei ? fencei_gap_max : GapMax, 0);
    state = StGap;
  endfunction

  // The longest phase, in cycles after the access's first cycle, at which the line is raised.
  function int unsigned phase_max();
    int unsigned len;
    case (kind)
      KindDevice: len = DeviceReadCycles;
      KindUncached: len = env.dmem.min_latency;
      default: len = PeriphAccessCycles;
    endcase
    return (len > Margin + 2) ? len - Margin - 2 : 0;
  endfunction

  function void step_round(int started);
    if (state == StGap) begin
      if (count_left > 0) begin
        count_left--;
        return;
      end
      if (kind == KindFencei) begin
        raise(1'b0);
        return;
      end
      state = StWaitAccess;
      return;
    end
    if (state == StWaitAccess && started >= 0) begin
      phase_access = started;
      count_left = $urandom_range(phase_max(), 0);
      state = StPhase;
    end
    if (state == StPhase) begin
      if (count_left > 0) begin
        count_left--;
        return;
      end
      raise(1'b0);
      return;
    end
    if (state == StSecondDelay) begin
      if (count_left > 0) begin
        count_left--;
        return;
      end
      raise(1'b1);
    end
  endfunction

  function void raise(bit second);
    req_t q;
    q.round = round;
    q.second = second;
    q.raised = now;
    q.captured = 0;
    q.access = -1;
    q.entry = 0;
    q.mepc = '0;
    q.latency = -1;
    q.after = -1;
    q.abandoned = 1'b0;
    q.late_accesses = 0;
    reqs.push_back(q);
    if (kind == KindNmi) env.irq.set_nmi(1'b1);
    else env.irq.set_irq(0, 1'b1);
    high_left = PulseCycles;
    state = StWaitEntry;
  endfunction

  function void drive_line();
    if (high_left == 0) return;
    high_left--;
    if (high_left != 0) return;
    if (kind == KindNmi) env.irq.set_nmi(1'b0);
    else env.irq.set_irq(0, 1'b0);
  endfunction

  function void check_entries();
    int worst_lat;
    int worst_after;
    int worst_first;
    int worst_second;
    int worst_i;
    int unsigned above_target;
    int unsigned above_report;
    int unsigned late_total;
    int unsigned late_entries;
    int unsigned abandoned;
    int unsigned at_fencei;
    int unsigned firsts;
    worst_lat = -1;
    worst_after = -1;
    worst_first = -1;
    worst_second = -1;
    worst_i = -1;
    above_target = 0;
    above_report = 0;
    late_total = 0;
    late_entries = 0;
    abandoned = 0;
    at_fencei = 0;
    firsts = 0;
    $display("ib_tb: entry kind %0d: %0d of %0d rounds, %0d requests, %0d entries (%0d unmatched)",
             kind, round, rounds, reqs.size(), entries, entries_unmatched);
    if (kind == 0) begin
      fail("the program gave no start word");
      return;
    end
    if (state != StDone) fail($sformatf("%0d of %0d rounds run", round, rounds));
    if (entries != reqs.size() || entries_unmatched != 0) begin
      fail($sformatf(
           "%0d entries for %0d requests (%0d unmatched)", entries, reqs.size(), entries_unmatched
           ));
    end
    foreach (reqs[i]) begin
      if (reqs[i].latency < 0) begin
        fail($sformatf("request %0d was not entered or not measured", i));
        continue;
      end
      if (reqs[i].latency > worst_lat) begin
        worst_lat = reqs[i].latency;
        worst_i = i;
      end
      if (reqs[i].late_accesses != 0) begin
        late_entries++;
        late_total += reqs[i].late_accesses;
      end
      if (loads_kind()) begin
        if (reqs[i].after < 0) begin
          fail($sformatf("request %0d: entered before the answer of the access in progress", i));
          continue;
        end
        if (reqs[i].after > worst_after) worst_after = reqs[i].after;
        if (reqs[i].after > int'(LatencyTarget)) above_target++;
      end else begin
        if (reqs[i].latency > int'(LatencyTarget)) above_target++;
        if (reqs[i].latency > int'(kind == KindUncached ? UncachedReportBound :
                                       FenceiReportBound)) begin
          above_report++;
        end
        if (!reqs[i].second) begin
          firsts++;
          if (reqs[i].abandoned) abandoned++;
          if (fencei_pc.exists(reqs[i].mepc)) at_fencei++;
          if (reqs[i].latency > worst_first) worst_first = reqs[i].latency;
        end else if (reqs[i].latency > worst_second) begin
          worst_second = reqs[i].latency;
        end
      end
    end
    if (worst_i >= 0) begin
      $display("ib_tb: the worst request:");
      print_req(worst_i);
    end
    if (premise_misses != 0) begin
      fail($sformatf("%0d requests missed the test's premise: %s", premise_misses, premise_msg));
    end
    if (loads_kind()) begin
      $display("ib_tb: entries behind an access in progress: %0d, latency from the request max %0d",
               reqs.size(), worst_lat);
      $display("ib_tb: after the answer of the access in progress: max %0d (bound %0d)",
               worst_after, AfterAccessBound);
      $display("ib_tb: %0d of %0d above the specification's %0d cycles beyond the access",
               above_target, reqs.size(), LatencyTarget);
      $display("ib_tb: accesses begun at the pins after a request, before its entry: %0d (%0d %s)",
               late_total, late_entries, "entries");
      if (worst_after > int'(AfterAccessBound)) begin
        fail($sformatf(
             "an entry %0d cycles after the answer of the access in progress (bound %0d)",
             worst_after,
             AfterAccessBound
             ));
      end
      if (late_total != 0) begin
        fail($sformatf(
             "%0d accesses began at the pins after the request and before the entry (%0d entries)",
             late_total,
             late_entries
             ));
      end
    end else begin
      $display(
        "ib_tb: first entries max %0d, second entries max %0d; %0d of %0d above %0d, %0d above %0d",
        worst_first, worst_second, above_target, reqs.size(), LatencyTarget, above_report,
        kind == KindUncached ? UncachedReportBound : FenceiReportBound);
      if (kind == KindUncached) begin
        $display("ib_tb: first entries that abandoned the read on the bus: %0d of %0d", abandoned,
                 firsts);
        if (abandoned * 2 < firsts) begin
          fail($sformatf(
               "premise: %0d of %0d first entries abandoned the Uncached read on the bus",
               abandoned,
               firsts
               ));
        end
      end else begin
        $display("ib_tb: first entries at the fence.i: %0d of %0d", at_fencei, firsts);
        if (at_fencei == 0) fail("premise: no first entry was taken at the fence.i");
        if (smc_watch) begin
          $display("ib_tb: entries at the fence.i %0d (in the clean %0d, in the invalidate %0d)",
                   smc_entries, smc_in_clean, smc_in_inval);
          $display("ib_tb: reads of line 0x%08x in the handlers of those entries: %0d", smc_line,
                   smc_refills);
          if (smc_in_clean == 0 || smc_in_inval == 0) begin
            fail("premise: no fence.i abandoned in its clean, or none in its invalidate");
          end
          if (smc_refills == 0) begin
            fail("premise: no handler refilled the watched line between fence.i attempts");
          end
        end
      end
      if (worst_lat > int'(LatencyTarget)) begin
        fail($sformatf(
             "an entry %0d cycles after its request exceeds the target of %0d (%0d of %0d)",
             worst_lat,
             LatencyTarget,
             above_target,
             reqs.size()
             ));
      end
    end
    $display("ib_tb: device reads %0d, device loads retired %0d", dev_reads, dev_loads);
    if (dev_reads != dev_loads) begin
      fail($sformatf(
           "%0d device-region reads on the data master for %0d device loads retired",
           dev_reads,
           dev_loads
           ));
    end
  endfunction
endclass
