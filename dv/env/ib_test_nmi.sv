// ib_test_nmi: runs a program (+elf) with the test bench driving nmi_i; every retirement and
// every NMI entry is checked by the reference model.
// NMI pulses (1 to 4 cycles high, at least 2 cycles low in between) come from two sources:
// - wake: when the core sleeps in wfi, a pulse after a random 0..+nmi_wake_max cycles
//   (default 24); the next wake pulse waits until the core has left wfi;
// - arm: a store of d to the NMI arm register (IB_TB_NMI_ARM) asks for a pulse driven d
//   cycles after the store's retirement (the program's timing sweep).
// End checks: every pulse gave exactly one NMI entry and no entry came without a pulse.
// With +nmi_latency the worst latency from a sampled nmi_i edge to the retirement of the
// handler's first instruction is reported as nmi_latency_cycles against the specification's
// interrupt-latency target (20 cycles, handler in ITCM); a miss fails the test. +verbose lists
// every NMI entry (mepc, latency).
class ib_test_nmi extends ib_test_base;
  localparam int unsigned LatencyTarget = 20;
  localparam int unsigned MinLowCycles = 2;

  int unsigned     wake_max;
  bit              report_latency;
  int unsigned     pulses;
  int unsigned     wake_pulses;
  int unsigned     arm_pulses;
  longint unsigned due[$];   // cycles at which an armed pulse is to start, in order

  function new(ib_env env);
    super.new(env);
    wake_max = 24;
    void'($value$plusargs("nmi_wake_max=%d", wake_max));
    report_latency = $test$plusargs("nmi_latency");
    pulses = 0;
    wake_pulses = 0;
    arm_pulses = 0;
  endfunction

  virtual task run();
    bit ok;
    start_program(ok);
    if (ok) begin
      drive_until_end();
      env.irq.set_nmi(1'b0);
    end
    memory_check();
    check_end();
    if (ok) check_nmi();
    report();
  endtask

  // One decision per core clock edge: end the pulse in progress, respect the low time, start
  // an armed pulse that is due, or start a wake pulse once the sleep delay has run out.
  virtual task drive_and_watch();
    int unsigned high_left;
    int unsigned low_cycles;
    int          sleep_delay;
    bit          woken;
    high_left = 0;
    low_cycles = MinLowCycles;
    sleep_delay = -1;
    woken = 1'b1;
    while (!stop) begin
      bit sleeping;
      longint unsigned now;
      @(env.irq.vif.cb);
      now = env.cycle();
      while (env.scoreboard.nmi_arm_cycle.size() > 0) begin
        due.push_back(
          env.scoreboard.nmi_arm_cycle.pop_front() +
                      longint'(env.scoreboard.nmi_arm_delay.pop_front()));
      end
      sleeping = env.probe.cb.core_sleep;
      if (!sleeping) woken = 1'b1;
      if (high_left > 0) begin
        high_left--;
        if (high_left == 0) begin
          env.irq.set_nmi(1'b0);
          low_cycles = 0;
        end
        continue;
      end
      if (low_cycles < MinLowCycles) begin
        low_cycles++;
        continue;
      end
      if (due.size() > 0 && now >= due[0]) begin
        void'(due.pop_front());
        arm_pulses++;
        start_pulse(high_left);
        continue;
      end
      if (sleeping && woken) begin
        if (sleep_delay < 0) sleep_delay = int'($urandom_range(wake_max, 0));
        if (sleep_delay == 0) begin
          sleep_delay = -1;
          woken = 1'b0;
          wake_pulses++;
          start_pulse(high_left);
        end else begin
          sleep_delay--;
        end
      end else begin
        sleep_delay = -1;
      end
    end
  endtask

  function void start_pulse(output int unsigned high_cycles);
    high_cycles = $urandom_range(4, 1);
    pulses++;
    env.irq.set_nmi(1'b1);
  endfunction

  function void check_nmi();
    ib_nmi_monitor m;
    m = env.nmi_mon;
    $display("ib_tb: NMI pulses %0d (wake %0d, armed %0d), edges %0d, entries %0d", pulses,
             wake_pulses, arm_pulses, m.edges, m.entries);
    if (due.size() != 0) fail($sformatf("%0d armed NMI pulses were never driven", due.size()));
    if (m.entries_without_edge != 0) begin
      fail($sformatf("%0d NMI entries without an nmi_i edge", m.entries_without_edge));
    end
    if (m.edges != pulses || m.entries != pulses) begin
      fail($sformatf(
           "NMI: %0d pulses driven, %0d edges seen, %0d entries taken", pulses, m.edges, m.entries
           ));
    end
    if (cfg.verbose) begin
      foreach (m.entry_mepc[i]) begin
        $display("ib_tb: NMI entry %0d: mepc 0x%08x, latency %0d", i, m.entry_mepc[i],
                 i < m.latency.size() ? m.latency[i] : -1);
      end
    end
    if (m.latency.size() > 0) begin
      int unsigned lo;
      lo = m.latency[0];
      foreach (m.latency[i]) if (m.latency[i] < lo) lo = m.latency[i];
      $display("ib_tb: NMI latency over %0d entries: min %0d, max %0d cycles", m.latency.size(),
               lo, m.max_latency);
    end
    if (!report_latency) return;
    // The latency comes from the retire port and nmi_i alone; a run that failed for another
    // reason (a reference-model mismatch the run continued past) still measured it.
    if (m.latency.size() == 0) begin
      ib_bench_stats::metric_line("nmi_latency_cycles", "not measured", $sformatf(
                                  "<= %0d", LatencyTarget), 1'b0);
      fail("nmi_latency_cycles not measured");
      return;
    end
    ib_bench_stats::metric_line("nmi_latency_cycles", $sformatf("%0d", m.max_latency), $sformatf(
                                "<= %0d", LatencyTarget), m.max_latency <= LatencyTarget);
    if (m.max_latency > LatencyTarget) begin
      fail($sformatf(
           "NMI latency %0d cycles exceeds the target of %0d", m.max_latency, LatencyTarget));
    end
  endfunction
endclass
