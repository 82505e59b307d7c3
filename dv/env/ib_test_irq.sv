// ib_test_irq: runs a program (+elf) whose stores to IB_TB_IRQ_ARM ask for interrupt requests
// on irq_i, and measures the interrupt controller's entry latency (doc/irq.rst). Every
// retirement and every interrupt record is checked by the reference model (ib_checker).
// An arm value holds the delay d [15:0], the source [21:16], level [24], preempt [25],
// measure [26], no-entry [27] and software [28]: d cycles after the store retires the
// source's line goes high, for two cycles (edge) or until a store of the source number to
// IB_TB_IRQ_CLR retires (level); a software request drives no line (the program sets the
// pending bit through ISP) and may be matched from the cycle it is seen. At every core clock edge the test samples the lines as the DUT captures them and
// the retire port; each controller entry (an interrupt record with mcause 0x8000_000B) is
// matched with the oldest request whose line has been captured high, and the cycles from that
// capture to the retirement of the next record (the handler's first instruction) are that
// request's latency. End checks: one entry per request without no-entry, a latency for every
// measured request. With +irq_latency the worst latency of the measured requests is reported
// as irq_latency_cycles (measure) and irq_preempt_latency_cycles (preempt) against the
// specification's 20 cycles (handler in ITCM); a miss fails the test. An arm value with
// bit 29 set is a control word instead: bit 30 = 1 starts continuous random host DMA into
// the DMA window at the top of DTCM (volatile in the model), 0 stops it; the test waits for
// the last burst before its end checks. With bit 31 set as well the control word starts (bit
// 30 = 1) or stops random source traffic instead: bursts of one to four random sources below
// 16 at random gaps of 40 to 440 cycles; the sources of the mask [15:0] are level sources,
// held high until the program clears them, the others pulse for one to three cycles. Their
// entries are checked by the reference model only (no request matching); at least one line
// in RandomEntryRatio must have given a controller entry.
// A control word with bits 29 and 28 set starts (bit 30 = 1) or stops NMI traffic: pulses of
// one to four cycles on nmi_i at random gaps of 120 to 600 cycles. At the end every pulse
// must have given one NMI entry (ib_nmi_monitor) and no entry may come without one; with
// +nmi_latency the worst from a sampled nmi_i edge to the retirement of the NMI handler's
// first instruction is reported as nmi_latency_cycles against the same 20 cycles.
// Device and peripheral accesses: a request with bit 22 (device) set is measured apart, as
// irq_latency_device_cycles: an interrupt that arrives while a device load or a peripheral
// access is already on its bus waits for it, so each such latency is held to 20 cycles plus
// the cycles in its window during which a device read of the data master or a peripheral
// access was outstanding (the figure is the worst latency, the pass the worst excess over
// that bound). Every device read on the data master must belong to one retired device load:
// at the end the test fails when the number of device-region AR handshakes differs from the
// number of device loads retired (a load that was abandoned after its read and executed
// again reads a device register twice).
// An IAR race request (bit 23, with no-entry: polled mode) checks the edge rule of doc/irq.rst
// against the acknowledge: the program writes IAR of the source (that bit alone) around the
// line's rise and then reads IPR. The test takes the cycle of the first IAR write to the
// controller (block 0's request port) after the request, and the IPR value of the first IPR
// load that retires after it: a rising edge sampled at the same clock edge as the IAR write
// must leave the pending bit set (the new edge is a new request), an edge sampled before it
// must be cleared by it; edges after it are not judged. At least one request must have put its
// edge in the IAR write's cycle.
class ib_test_irq extends ib_test_base;
  localparam int unsigned LatencyTarget = 20;
  localparam int unsigned EdgeHighCycles = 2;
  localparam bit [31:0] IrqCtrlCause = 32'h8000_000B;
  localparam int unsigned RandomEntryRatio = 4;

  typedef struct {
    int unsigned     source;
    bit              level;
    bit              preempt;
    bit              measure;
    bit              no_entry;
    bit              software;
    bit              device;
    bit              iar_race;
    longint unsigned iar_cycle;  // cycle of the IAR write to the controller (0: not yet)
    bit              iar_judged;
    longint unsigned due;        // cycle at which the line goes high
    longint unsigned captured;   // cycle whose edge captured the line high (0: not yet)
    bit              entered;
    int              latency;    // -1 until measured
    int unsigned     bus_cycles; // cycles of the window with a device or peripheral access
  } req_t;

  localparam bit [31:0] IrqcBase = 32'h5000_0000;
  localparam bit [15:0] IarOffset = 16'h0018;
  localparam bit [31:0] IprOffset = 32'h0000_0008;
  localparam bit [31:0] DeviceBase = 32'h6000_0000;
  localparam bit [31:0] DeviceBytes = 32'h2000_0000;

  bit              report_latency;
  longint unsigned now;
  req_t            reqs[$];
  int unsigned     entries;
  int unsigned     entries_unmatched;
  int              waiting;      // request whose handler's first instruction is awaited, or -1
  int unsigned     high_left[64];
  bit              dma_used;
  bit              rnd_on;
  bit              rnd_used;
  bit [15:0]       rnd_level_mask;
  int unsigned     rnd_gap;
  int unsigned     rnd_raised;
  bit              report_nmi;
  bit              nmi_on;
  bit              nmi_used;
  int unsigned     nmi_gap;
  int unsigned     nmi_high_left;
  int unsigned     nmi_pulses;
  // Device reads on the data master and device loads retired; read IDs outstanding
  longint unsigned dev_reads;
  longint unsigned dev_loads;
  bit [15:0]       dev_rd_ids;
  int unsigned     iar_same_cycle;  // IAR race requests whose edge came in the write's cycle
  int unsigned     iar_races;

  function new(ib_env env);
    super.new(env);
    report_latency = $test$plusargs("irq_latency");
    now = 0;
    entries = 0;
    entries_unmatched = 0;
    waiting = -1;
    foreach (high_left[i]) high_left[i] = 0;
    dma_used = 1'b0;
    rnd_on = 1'b0;
    rnd_used = 1'b0;
    rnd_level_mask = '0;
    rnd_gap = 0;
    rnd_raised = 0;
    report_nmi = $test$plusargs("nmi_latency");
    nmi_on = 1'b0;
    nmi_used = 1'b0;
    nmi_gap = 0;
    nmi_high_left = 0;
    nmi_pulses = 0;
    dev_reads = 0;
    dev_loads = 0;
    dev_rd_ids = '0;
    iar_same_cycle = 0;
    iar_races = 0;
  endfunction

  virtual task run();
    bit ok;
    start_program(ok);
    if (ok) begin
      drive_until_end();
      env.irq.set_nmi(1'b0);
      if (dma_used) drain_dma();
    end
    check_end();
    if (ok) check_irq();
    if (ok) check_nmi();
    report();
  endtask

  // One pass per core clock edge: new requests, line changes, captures, retire records.
  virtual task drive_and_watch();
    while (!stop) begin
      bit [63:0] lines;
      ib_if_pkg::ib_retire_t [1:0] r;
      @(env.probe.cb);
      now++;
      lines = env.irq.vif.mon_cb.irq;
      r = env.probe.cb.retire;
      take_requests();
      foreach (reqs[i]) begin
        if (reqs[i].due != 0 && reqs[i].captured == 0 && lines[reqs[i].source]) begin
          reqs[i].captured = now;
        end
      end
      watch_bus(r);
      watch_iar(r);
      for (int s = 0; s < 2; s++) begin
        if (r[s].valid) watch_record(r[s]);
      end
      drive_lines();
    end
  endtask

  function bit is_device(bit [31:0] addr);
    return addr >= DeviceBase && addr - DeviceBase < DeviceBytes;
  endfunction

  // Device reads and peripheral accesses of this cycle: counts, and the bus time of every
  // request whose handler has not been entered yet.
  function void watch_bus(ib_if_pkg::ib_retire_t [1:0] r);
    bit busy;
    if (env.probe.cb.daxi_ar_hs && is_device(env.probe.cb.daxi_araddr)) begin
      dev_reads++;
      dev_rd_ids[env.probe.cb.daxi_arid] = 1'b1;
    end
    busy = dev_rd_ids != '0 || env.periph.vif.cb.rd || env.periph.vif.cb.wr;
    if (env.probe.cb.daxi_rvalid) dev_rd_ids[env.probe.cb.daxi_rid] = 1'b0;
    for (int s = 0; s < 2; s++) begin
      if (r[s].valid && !r[s].irq && !r[s].trap && r[s].mem_valid && !r[s].mem_we && is_device(
          r[s].mem_addr
        )) begin
        dev_loads++;
      end
    end
    if (!busy) return;
    foreach (reqs[i]) begin
      if (reqs[i].captured != 0 && reqs[i].latency < 0) reqs[i].bus_cycles++;
    end
  endfunction

  // IAR race requests: the IAR write's cycle at the controller, then the IPR load's value.
  function void watch_iar(ib_if_pkg::ib_retire_t [1:0] r);
    if (env.probe.cb.irqc_req_valid && env.probe.cb.fault_req_we &&
        (env.probe.cb.fault_req_addr & ~16'h0004) == IarOffset) begin
      foreach (reqs[i]) begin
        if (reqs[i].iar_race && reqs[i].iar_cycle == 0 && reqs[i].due != 0 &&
            (env.probe.cb.fault_req_addr[2] == (reqs[i].source >= 32))) begin
          reqs[i].iar_cycle = now;
          break;
        end
      end
    end
    for (int s = 0; s < 2; s++) begin
      if (!r[s].valid || r[s].irq || r[s].trap || !r[s].mem_valid || r[s].mem_we) continue;
      if ((r[s].mem_addr & ~32'h4) != IrqcBase + IprOffset) continue;
      foreach (reqs[i]) begin
        if (reqs[i].iar_race && reqs[i].iar_cycle != 0 && !reqs[i].iar_judged &&
            r[s].mem_addr[2] == (reqs[i].source >= 32)) begin
          judge_iar(i, r[s].rd_wdata[reqs[i].source%32]);
          break;
        end
      end
    end
  endfunction

  function void judge_iar(int i, bit pending);
    reqs[i].iar_judged = 1'b1;
    iar_races++;
    if (cfg.verbose) begin
      $display("ib_tb: IAR race source %0d: edge at %0d, IAR write at %0d, IPR bit %0d",
               reqs[i].source, reqs[i].captured, reqs[i].iar_cycle, pending);
    end
    if (reqs[i].captured == 0 || reqs[i].captured > reqs[i].iar_cycle) return;
    if (reqs[i].captured == reqs[i].iar_cycle) begin
      iar_same_cycle++;
      if (!pending) begin
        fail($sformatf(
             "source %0d: the rising edge sampled with the IAR write (cycle %0d) was lost",
             reqs[i].source,
             reqs[i].iar_cycle
             ));
      end
    end else if (pending) begin
      fail($sformatf(
           "source %0d: the IAR write at cycle %0d left the pending bit of the edge at %0d",
           reqs[i].source,
           reqs[i].iar_cycle,
           reqs[i].captured
           ));
    end
  endfunction

  function void take_requests();
    while (env.scoreboard.irq_arm_cycle.size() > 0) begin
      req_t q;
      bit [31:0] v;
      void'(env.scoreboard.irq_arm_cycle.pop_front());
      v = env.scoreboard.irq_arm_value.pop_front();
      if (v[29] && v[31]) begin
        rnd_on = v[30];
        rnd_used = 1'b1;
        rnd_level_mask = v[15:0];
        continue;
      end
      if (v[29] && v[28]) begin
        nmi_on = v[30];
        nmi_used = 1'b1;
        continue;
      end
      if (v[29]) begin
        dma_control(v[30]);
        continue;
      end
      q.source = 32'(v[21:16]);
      q.level = v[24];
      q.preempt = v[25];
      q.measure = v[26];
      q.no_entry = v[27];
      q.software = v[28];
      q.device = v[22];
      q.iar_race = v[23];
      q.iar_cycle = 0;
      q.iar_judged = 1'b0;
      q.bus_cycles = 0;
      q.due = q.software ? 0 : now + longint'(v[15:0]);
      q.captured = q.software ? now : 0;
      q.entered = 1'b0;
      q.latency = -1;
      if (q.source >= cfg.irq_sources) begin
        fail($sformatf("interrupt request for source %0d of %0d", q.source, cfg.irq_sources));
      end
      reqs.push_back(q);
    end
    while (env.scoreboard.irq_clr_cycle.size() > 0) begin
      bit [31:0] v;
      void'(env.scoreboard.irq_clr_cycle.pop_front());
      v = env.scoreboard.irq_clr_value.pop_front();
      if (v < 64) env.irq.set_irq(v, 1'b0);
    end
  endfunction

  // Starts or stops continuous host DMA into the DMA window (random bursts, some with errors).
  function void dma_control(bit on);
    if (on && !dma_used) begin
      ib_model_add_volatile(cfg.dma_base, cfg.dma_bytes);
      env.host.dma_base = cfg.dma_base;
      env.host.dma_bytes = cfg.dma_bytes;
      env.host.full_rate = 1'b0;
      env.host.dma_outstanding = 4;
      env.host.dma_error_pct = 3;
      dma_used = 1'b1;
    end
    env.host.dma_on = on;
    env.dtcm_mon.enabled = on;
  endfunction

  task drain_dma();
    longint unsigned limit;
    env.host.dma_on = 1'b0;
    limit = env.cycle() + 20000;
    while (!env.host.idle() && env.cycle() < limit) @(env.ctrl.cb);
    if (!env.host.idle()) fail("DMA bursts still outstanding 20000 cycles after the last one");
    env.dtcm_mon.enabled = 1'b0;
    $display("ib_tb: DMA: %0d writes, %0d reads; core DTCM accesses %0d, %0d waited",
             env.host.writes_done, env.host.reads_done, env.dtcm_mon.accesses,
             env.dtcm_mon.waited_accesses);
  endtask

  // Random source traffic: a burst of one to four sources after a random gap.
  function void drive_random();
    int unsigned n;
    int unsigned sources;
    if (!rnd_on) return;
    if (rnd_gap > 0) begin
      rnd_gap--;
      return;
    end
    sources = (cfg.irq_sources < 16) ? cfg.irq_sources : 16;
    n = 1 + $urandom_range(3);
    for (int unsigned k = 0; k < n; k++) begin
      int unsigned s;
      s = $urandom_range(sources - 1);
      env.irq.set_irq(s, 1'b1);
      if (!rnd_level_mask[s]) high_left[s] = 1 + $urandom_range(2);
      rnd_raised++;
    end
    rnd_gap = 40 + $urandom_range(400);
  endfunction

  // Raises the lines of requests that are due; ends edge pulses.
  function void drive_lines();
    for (int unsigned s = 0; s < 64; s++) begin
      if (high_left[s] > 0) begin
        high_left[s]--;
        if (high_left[s] == 0) env.irq.set_irq(s, 1'b0);
      end
    end
    foreach (reqs[i]) begin
      if (reqs[i].due == now && !reqs[i].software) begin
        env.irq.set_irq(reqs[i].source, 1'b1);
        if (!reqs[i].level) high_left[reqs[i].source] = EdgeHighCycles;
      end
    end
    drive_random();
    drive_nmi();
  endfunction

  // NMI traffic: one pulse at a time, the next one after a random gap from its start.
  function void drive_nmi();
    if (nmi_high_left > 0) begin
      nmi_high_left--;
      if (nmi_high_left == 0) env.irq.set_nmi(1'b0);
    end
    if (nmi_gap > 0) begin
      nmi_gap--;
      return;
    end
    if (!nmi_on) return;
    env.irq.set_nmi(1'b1);
    nmi_high_left = 1 + $urandom_range(3);
    nmi_pulses++;
    nmi_gap = 120 + $urandom_range(480);
  endfunction

  function void check_nmi();
    ib_nmi_monitor m;
    string target;
    m = env.nmi_mon;
    target = $sformatf("<= %0d", LatencyTarget);
    if (!nmi_used) return;
    $display("ib_tb: NMI pulses %0d, edges %0d, entries %0d; latency max %0d over %0d", nmi_pulses,
             m.edges, m.entries, m.max_latency, m.latency.size());
    if (nmi_pulses == 0) fail("NMI traffic drove no pulse");
    if (m.entries_without_edge != 0 || m.edges != nmi_pulses || m.entries != nmi_pulses) begin
      fail($sformatf(
           "NMI: %0d pulses, %0d edges, %0d entries (%0d without an edge)",
           nmi_pulses,
           m.edges,
           m.entries,
           m.entries_without_edge
           ));
    end
    if (!report_nmi) return;
    if (m.latency.size() == 0) begin
      ib_bench_stats::metric_line("nmi_latency_cycles", "not measured", target, 1'b0);
      fail("nmi_latency_cycles not measured");
      return;
    end
    ib_bench_stats::metric_line("nmi_latency_cycles", $sformatf("%0d", m.max_latency), target,
                                m.max_latency <= LatencyTarget);
    if (m.max_latency > LatencyTarget) begin
      fail($sformatf(
           "nmi_latency_cycles: %0d cycles exceeds the target of %0d", m.max_latency, LatencyTarget
           ));
    end
  endfunction

  function void watch_record(ib_if_pkg::ib_retire_t r);
    if (r.irq) begin
      int match;
      if (r.cause != IrqCtrlCause) return;
      entries++;
      match = -1;
      foreach (reqs[i]) begin
        if (match < 0 && !reqs[i].entered && !reqs[i].no_entry && reqs[i].captured != 0) begin
          match = i;
        end
      end
      if (match < 0) begin
        entries_unmatched++;
        waiting = -1;
        return;
      end
      reqs[match].entered = 1'b1;
      waiting = match;
    end else if (waiting >= 0) begin
      reqs[waiting].latency = int'(now - reqs[waiting].captured);
      if (cfg.verbose) begin
        $display("ib_tb: irq source %0d entered, handler at 0x%08x, latency %0d",
                 reqs[waiting].source, r.pc, reqs[waiting].latency);
      end
      waiting = -1;
    end
  endfunction

  function void check_irq();
    int unsigned expected;
    int worst_main;
    int worst_preempt;
    int unsigned n_main;
    int unsigned n_preempt;
    int worst_dev;
    int worst_excess;
    int unsigned n_dev;
    expected = 0;
    worst_dev = -1;
    worst_excess = -1000000;
    n_dev = 0;
    worst_main = -1;
    worst_preempt = -1;
    n_main = 0;
    n_preempt = 0;
    foreach (reqs[i]) begin
      if (!reqs[i].no_entry) expected++;
      if (reqs[i].no_entry && reqs[i].entered) begin
        fail($sformatf("request %0d (source %0d) was entered", i, reqs[i].source));
      end
      if (!reqs[i].no_entry && !reqs[i].entered) begin
        fail($sformatf("request %0d (source %0d) was never entered", i, reqs[i].source));
      end
      if ((reqs[i].measure || reqs[i].preempt || reqs[i].device) && reqs[i].latency < 0) begin
        fail($sformatf("request %0d (source %0d) has no latency", i, reqs[i].source));
      end
      if (reqs[i].device && reqs[i].latency >= 0) begin
        n_dev++;
        if (reqs[i].latency > worst_dev) worst_dev = reqs[i].latency;
        if (reqs[i].latency - int'(reqs[i].bus_cycles) > worst_excess) begin
          worst_excess = reqs[i].latency - int'(reqs[i].bus_cycles);
        end
      end
      if (reqs[i].measure && reqs[i].latency >= 0) begin
        n_main++;
        if (reqs[i].latency > worst_main) worst_main = reqs[i].latency;
      end
      if (reqs[i].preempt && reqs[i].latency >= 0) begin
        n_preempt++;
        if (reqs[i].latency > worst_preempt) worst_preempt = reqs[i].latency;
      end
    end
    $display("ib_tb: interrupt requests %0d, controller entries %0d (%0d unmatched)", reqs.size(),
             entries, entries_unmatched);
    $display("ib_tb: latency over %0d entries: max %0d; preemption over %0d: max %0d", n_main,
             worst_main, n_preempt, worst_preempt);
    foreach (reqs[i]) begin
      if (reqs[i].iar_race && !reqs[i].iar_judged) begin
        fail($sformatf("IAR race request %0d (source %0d) was never judged", i, reqs[i].source));
      end
    end
    if (iar_races > 0) begin
      $display("ib_tb: IAR races %0d, %0d with the edge in the write's cycle", iar_races,
               iar_same_cycle);
      if (iar_same_cycle == 0) fail("no IAR race put its edge in the IAR write's cycle");
    end
    $display("ib_tb: device reads %0d, device loads retired %0d", dev_reads, dev_loads);
    if (dev_reads != dev_loads) begin
      fail($sformatf(
           "%0d device-region reads on the data master for %0d device loads retired",
           dev_reads,
           dev_loads
           ));
    end
    if (n_dev > 0) begin
      $display("ib_tb: device and peripheral window: %0d entries, latency max %0d, %s %0d", n_dev,
               worst_dev, "max beyond the access on the bus", worst_excess);
    end
    if (rnd_used) begin
      $display("ib_tb: random source traffic: %0d lines raised", rnd_raised);
      if (rnd_raised == 0) fail("random source traffic raised no line");
      // The traffic's premise: most raised lines are entered (disabled sources, the
      // threshold and merged edges drop some); a controller that enters too few fails.
      if (entries * RandomEntryRatio < rnd_raised) begin
        fail($sformatf(
             "random source traffic: %0d controller entries for %0d lines raised (at least 1 in %0d)",
             entries,
             rnd_raised,
             RandomEntryRatio
             ));
      end
    end
    if (!rnd_used && (entries != expected || entries_unmatched != 0)) begin
      fail($sformatf(
           "%0d controller entries for %0d requests that expect one (%0d unmatched)",
           entries,
           expected,
           entries_unmatched
           ));
    end
    if (!report_latency) return;
    report_metric("irq_latency_cycles", worst_main, n_main);
    report_metric("irq_preempt_latency_cycles", worst_preempt, n_preempt);
    if (n_dev > 0) report_device_metric(worst_dev, worst_excess);
  endfunction

  // irq_latency_device_cycles: the worst latency of the device window, whose bound is 20
  // cycles plus the access on the bus (met when the worst excess over the access is <= 20).
  function void report_device_metric(int worst, int worst_excess);
    string target;
    bit ok;
    target = $sformatf("<= %0d + the access on its bus; worst beyond the access %0d",
                       LatencyTarget, worst_excess);
    ok = !failed;
    ib_bench_stats::metric_line("irq_latency_device_cycles", $sformatf("%0d", worst), target,
                                ok && worst_excess <= int'(LatencyTarget));
    if (worst_excess > int'(LatencyTarget)) begin
      fail($sformatf(
           "irq_latency_device_cycles: %0d cycles beyond the access on the bus exceed %0d",
           worst_excess,
           LatencyTarget
           ));
    end
  endfunction

  function void report_metric(string name, int worst, int unsigned samples);
    string target;
    bit ok;
    target = $sformatf("<= %0d", LatencyTarget);
    // A figure measured in a run that has already failed is printed, but never as a pass.
    ok = !failed;
    if (samples == 0) begin
      ib_bench_stats::metric_line(name, "not measured", target, 1'b0);
      fail($sformatf("%s not measured", name));
      return;
    end
    ib_bench_stats::metric_line(name, $sformatf("%0d", worst), target,
                                ok && worst <= LatencyTarget);
    if (worst > LatencyTarget) begin
      fail($sformatf("%s: %0d cycles exceeds the target of %0d", name, worst, LatencyTarget));
    end
  endfunction
endclass
