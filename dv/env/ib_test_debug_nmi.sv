// ib_test_debug_nmi: debug mode and the NMI (doc/debug.rst, "Run control"), on
// dv/tests/cases/nmi_wfi.S under the reference-model checker. In the first round the core is
// halted while it sleeps in wfi (the wfi retires, dpc is the next instruction) and an nmi_i
// pulse comes while it is halted: the NMI stays pending (dcsr.nmip 1, no entry for 200 cycles)
// and is taken at once after the resume, where an execute trigger (action 1) on the handler's
// first instruction halts the core inside the NMI handler: dcsr.cause 2, dpc the handler,
// mnepc the instruction after the wfi, mnstatus NMIE 0 with MNPP M. One instruction of the
// handler is stepped, then the core resumes and the handler returns with mnret. Every later
// wfi is woken by an NMI pulse. End checks: every pulse gave one NMI entry, the program's own
// checks (one entry per round, mnepc, mnstatus) and the model's.
class ib_test_debug_nmi extends ib_test_debug_ops;
  localparam bit [15:0] RegMnepc = 16'h0741;
  localparam bit [15:0] RegMnstatus = 16'h0744;
  localparam bit [31:0] MnstatusMnppM = 32'h0000_1800;
  localparam int unsigned SleepLimit = 20000;
  localparam int unsigned NmiPendCycles = 200;

  int unsigned nmi_pulses;

  function new(ib_env env);
    super.new(env);
    nmi_pulses = 0;
  endfunction

  // One nmi_i pulse of two core cycles
  task nmi_pulse();
    @(env.irq.vif.cb);
    env.irq.set_nmi(1'b1);
    repeat (2) @(env.irq.vif.cb);
    env.irq.set_nmi(1'b0);
    repeat (2) @(env.irq.vif.cb);
    nmi_pulses++;
  endtask

  // Waits until the core sleeps in wfi (or the program ends); returns 0 on a time-out.
  task wait_sleep(output bit ok);
    int unsigned n;
    n = 0;
    while (!env.probe.cb.core_sleep && !env.scoreboard.done && !env.scoreboard.failed &&
           n < SleepLimit) begin
      @(env.ctrl.cb);
      n++;
    end
    ok = env.probe.cb.core_sleep;
  endtask

  task case_nmi();
    bit [31:0] dpc;
    bit [31:0] value;
    bit [31:0] after_wfi;
    bit [31:0] handler;
    bit        ok;
    int unsigned entries;
    after_wfi = symbol("after_wfi");
    handler = symbol("nmi_handler");
    wait_sleep(ok);
    if (!ok) begin
      fail("premise: the core never slept in the first wfi");
      return;
    end
    halt();
    check_halt(3'd3, dpc);
    if (dpc != after_wfi)
      fail($sformatf("halt in wfi: dpc 0x%08x, expected 0x%08x", dpc, after_wfi));
    wr(RegTselect, 32'd0);
    wr(RegTdata2, handler);
    wr(RegTdata1, T1Dmode | T1ActionDbg | T1M | T1Execute);
    // An NMI while halted stays pending
    entries = env.nmi_mon.entries;
    nmi_pulse();
    repeat (NmiPendCycles) @(env.ctrl.cb);
    rd(RegDcsr, value);
    if (!value[ib_dbg_pkg::DcsrNmip])
      fail($sformatf("dcsr 0x%08x: nmip 0 with the NMI pending", value));
    if (env.nmi_mon.entries != entries) fail("an NMI was taken while halted");
    // Resume: the NMI is taken at once and the trigger halts at the handler
    resume(dpc);
    wait_trigger_halt();
    check_halt(3'd2, dpc);
    if (env.nmi_mon.entries != entries + 1) fail("the pending NMI was not taken after the resume");
    if (dpc != handler)
      fail($sformatf("trigger in the NMI handler: dpc 0x%08x, handler 0x%08x", dpc, handler));
    rd(RegMnepc, value);
    if (value != after_wfi)
      fail($sformatf("mnepc 0x%08x in the handler, expected 0x%08x", value, after_wfi));
    rd(RegMnstatus, value);
    if (value != MnstatusMnppM) fail($sformatf("mnstatus 0x%08x in the NMI handler", value));
    rd(RegDcsr, value);
    if (value[ib_dbg_pkg::DcsrNmip]) fail($sformatf("dcsr 0x%08x: nmip 1 after the entry", value));
    wr(RegTdata1, 32'd0);
    step(dpc, 1'b0, dpc);
    clear_step();
    if (dpc == handler) fail("the step in the NMI handler did not advance");
    resume(dpc);
    // The other rounds: an NMI pulse wakes each wfi
    while (!env.scoreboard.done && !env.scoreboard.failed && !failed) begin
      wait_sleep(ok);
      if (!ok) break;
      repeat ($urandom_range(24, 0)) @(env.ctrl.cb);
      nmi_pulse();
      while (env.probe.cb.core_sleep) @(env.ctrl.cb);
    end
  endtask

  virtual task run();
    bit ok;
    start_program(ok);
    if (ok) begin
      write_ok(ADmcontrol, DmActive, "dmactive");
      case_nmi();
      wait_end();
      memory_check();
    end
    check_end();
    $display("ib_tb: debug nmi: %0d NMI pulses, %0d entries, %0d edges, %0d halts", nmi_pulses,
             env.nmi_mon.entries, env.nmi_mon.edges, halts_done);
    if (ok && (env.nmi_mon.entries != nmi_pulses || env.nmi_mon.edges != nmi_pulses ||
               env.nmi_mon.entries_without_edge != 0)) begin
      fail(
        $sformatf(
        "%0d NMI pulses, %0d edges, %0d entries", nmi_pulses, env.nmi_mon.edges, env.nmi_mon.entries
        ));
    end
    report();
  endtask
endclass
