// ib_test_debug_robust: the debug module's behaviour at module and debug resets, at a resume
// during a system-bus access and at its integration inputs, over the APB4 port while
// dv/tests/cases/debug_target.S runs under the reference-model checker with host DMA
// (doc/debug.rst). +dbg_case= chooses the case:
//   dmactive_read  dmcontrol reads while dmactive is 0: no PSLVERR, the register's value (0),
//                  then 1 after dmactive is written; a data0 read while inactive gets PSLVERR.
//   module_reset   a system-bus read of the slow peripheral in flight, then dmactive 0 and 1:
//                  sbbusy and sberror read 0 at once (the module reset abandoned the access);
//                  an abstract read of x5 that waits behind the abandoned access: a data0 read
//                  while it is busy gets PSLVERR and cmderr 1 (busy), a data1 write refused
//                  the same way leaves data1 at 0; the command then returns x5 as the
//                  checked records wrote it, not the peripheral's word.
//   reset_tag      the debug domain reset alone while a system-bus read of the slow peripheral
//                  is in flight, then an abstract read of x5: x5's value, not the stale answer
//                  of the read (the operation tag survives the debug reset).
//   resume_sysbus  resumereq while a system-bus read of the slow peripheral is in flight: the
//                  core stays halted (dmstatus) while sbbusy reads 1, the read completes
//                  without sberror, then the core resumes (allresumeack) and the program runs
//                  to its end.
//   status_word    after the program's end, core resets (ndmreset with halt-on-reset) with
//                  dmstatus read back to back from the release until the halt: no read may
//                  mix two states (halted or running while unavailable, halted and running).
//   integration    the ndmreset request output follows dmcontrol.ndmreset; with the
//                  authentication input low, dmstatus.authenticated reads 0 and dmcontrol
//                  writes are refused (no halt); with the debug-disable input high, the same,
//                  no halt request reaches the core, and a core halted before is released.
// Expected values come from the checked records (GPRs), the test's own writes and
// doc/debug.rst.
class ib_test_debug_robust extends ib_test_debug_ops;
  localparam bit [31:0] SlowAddr = 32'h4000_0200;
  localparam int unsigned SlowWait = 200;
  localparam int unsigned Tries = 40;
  localparam int unsigned QuietCycles = 3000;
  localparam int unsigned ReleaseCycles = 400;
  localparam int unsigned WaitLimitCycles = 12;  // ib_dbg_apb's WaitLimit
  localparam int unsigned StatusResets = 40;
  localparam int unsigned StatusReads = 24;

  function new(ib_env env);
    super.new(env);
  endfunction

  // Starts a system-bus read of the slow peripheral; returns 1 if it is still in flight after
  // its transfer (the transfer waited its whole WaitLimit: sbbusy).
  task slow_read(output bit in_flight);
    bit [31:0]   value;
    bit          slverr;
    bit          timeout;
    int unsigned w;
    cfg.periph_wait_max = SlowWait;
    write_ok(ASbcs, sbcs_value(2, 1'b1, 1'b0, 1'b0), "sbcs");
    env.apb.transfer(1'b1, ASbaddress0, SlowAddr, 4'hF, value, slverr, timeout, w);
    if (slverr || timeout) fail("a system-bus read of the slow peripheral failed");
    in_flight = (w >= WaitLimitCycles);
    if (!in_flight) begin
      read_ok(ASbcs, value, "sbcs");
      sb_read_end(value);
    end
  endtask

  // An abstract read of a GPR whose command may stay busy after its transfer; returns whether
  // it was seen busy, after the busy checks of data0 and data1 when it was.
  task gpr_read_wait(int unsigned r, bit check_busy, output bit [31:0] value, output bit busy_seen);
    bit [31:0]   acs;
    bit [31:0]   d1;
    bit          slverr;
    int unsigned w;
    busy_seen = 1'b0;
    apb_write(ACommand, CmdRead | 32'(RegGpr0 + 16'(r)), slverr);
    if (slverr) fail($sformatf("abstract read of x%0d got PSLVERR", r));
    read_ok(AAbstractcs, acs, "abstractcs");
    if (acs[12] && check_busy) begin
      // The command may end between the two reads: busy counts as seen only if data0 was
      // refused; a data0 read that was served finds the command done.
      apb_read(AData0, value, slverr, w);
      busy_seen = slverr;
      if (busy_seen) begin
        apb_write(AData1, 32'h0BAD_DA7A, slverr);
        read_ok(AAbstractcs, acs, "abstractcs");
        if (acs[10:8] != 3'd1) begin
          fail($sformatf("cmderr %0d after a data0 read while busy, expected 1", acs[10:8]));
        end
        read_ok(AData1, d1, "data1");
        // data1 is 0 after the module reset
        if (slverr && d1 != 32'd0) fail($sformatf("data1 0x%08x: written while busy", d1));
        if (!slverr && d1 != 32'h0BAD_DA7A) fail($sformatf("data1 0x%08x: write lost", d1));
      end else begin
        read_ok(AAbstractcs, acs, "abstractcs");
        if (acs[12]) fail("data0 read while the command is busy without PSLVERR");
      end
    end
    for (int unsigned n = 0; n < PollLimit && acs[12]; n++) read_ok(AAbstractcs, acs, "abstractcs");
    if (acs[12]) fail("abstractcs.busy still 1");
    if (busy_seen) begin
      write_ok(AAbstractcs, 32'h0000_0700, "cmderr clear");
    end else if (acs[10:8] != 0) begin
      fail($sformatf("abstract read of x%0d: cmderr %0d", r, acs[10:8]));
    end
    read_ok(AData0, value, "data0");
  endtask

  task expect_gpr(int unsigned r, bit [31:0] value, string what);
    if (env.scoreboard.gpr_written[r] && value != env.scoreboard.gpr[r]) begin
      fail($sformatf(
           "%s: x%0d read 0x%08x, the checked records wrote 0x%08x",
           what,
           r,
           value,
           env.scoreboard.gpr[r]
           ));
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------------------------
  task case_dmactive_read();
    bit [31:0]   value;
    bit          slverr;
    int unsigned w;
    wait_cycles_or_end(300);
    write_ok(ADmcontrol, 32'd0, "dmactive 0");
    apb_read(ADmcontrol, value, slverr, w);
    if (slverr) fail("dmcontrol read while dmactive is 0 got PSLVERR");
    if (value != 32'd0) fail($sformatf("dmcontrol 0x%08x while inactive, expected 0", value));
    apb_read(AData0, value, slverr, w);
    if (!slverr) fail("data0 read while dmactive is 0 without PSLVERR");
    write_ok(ADmcontrol, DmActive, "dmactive 1");
    read_ok(ADmcontrol, value, "dmcontrol");
    if (value != DmActive) fail($sformatf("dmcontrol 0x%08x after dmactive, expected 1", value));
  endtask

  task case_module_reset();
    bit [31:0] dpc;
    bit [31:0] value;
    bit        in_flight;
    bit        busy_seen;
    wait_cycles_or_end(300);
    halt();
    check_halt(3'd3, dpc);
    busy_seen = 1'b0;
    for (int unsigned i = 0; i < Tries && !busy_seen && !failed; i++) begin
      slow_read(in_flight);
      if (!in_flight) continue;
      write_ok(ADmcontrol, 32'd0, "dmactive 0 during the read");
      write_ok(ADmcontrol, DmActive, "dmactive 1");
      read_ok(ASbcs, value, "sbcs");
      if (value[21] || value[14:12] != 0) begin
        fail($sformatf("sbcs 0x%08x after the module reset: the access was not abandoned", value));
      end
      gpr_read_wait(5, 1'b1, value, busy_seen);
      expect_gpr(5, value, "after a module reset during a system-bus read");
    end
    cfg.periph_wait_max = 0;
    if (!busy_seen) fail("premise: no command was seen busy behind the abandoned access");
    check_gprs();
    resume(dpc);
  endtask

  task case_reset_tag();
    bit [31:0] dpc;
    bit [31:0] value;
    bit        in_flight;
    bit        busy_seen;
    bit        met;
    wait_cycles_or_end(300);
    halt();
    check_halt(3'd3, dpc);
    met = 1'b0;
    for (int unsigned i = 0; i < Tries && !met && !failed; i++) begin
      // A debug reset first, so that the read is the first operation after one.
      dbg_reset();
      slow_read(in_flight);
      if (!in_flight) continue;
      met = 1'b1;
      dbg_reset();
      gpr_read_wait(5, 1'b0, value, busy_seen);
      expect_gpr(5, value, "after a debug reset during a system-bus read");
    end
    cfg.periph_wait_max = 0;
    if (!met) fail("premise: no system-bus read was in flight at a debug reset");
    check_gprs();
    resume(dpc);
  endtask

  // The debug domain's reset alone for a few debug cycles, then dmactive.
  task dbg_reset();
    repeat (2) @(env.apb.vif.cb);
    env.ctrl.dbg_rst_n = 1'b0;
    repeat (3) @(env.apb.vif.cb);
    #($urandom_range(9000, 1));
    env.ctrl.dbg_rst_n = 1'b1;
    repeat (4) @(env.apb.vif.cb);
    write_ok(ADmcontrol, DmActive, "dmactive after the debug reset");
  endtask

  // resumereq while the read is in flight: until sbbusy reads 0 the core must stay halted
  // (dmstatus is read before sbcs, and both lag the core, so a running hart seen before an
  // sbbusy of 1 ran during the access). A read that ended before the resume write is retried.
  task case_resume_sysbus();
    bit [31:0] dpc;
    bit [31:0] value;
    bit [31:0] status;
    bit        in_flight;
    bit        met;
    wait_cycles_or_end(300);
    met = 1'b0;
    for (int unsigned i = 0; i < Tries && !met && !failed && !env.scoreboard.done; i++) begin
      halt();
      check_halt(3'd3, dpc);
      slow_read(in_flight);
      env.scoreboard.expect_pc = dpc;
      env.scoreboard.expect_pc_valid = 1'b1;
      write_ok(ADmcontrol, DmActive | DmResumereq, "resumereq");
      if (in_flight) begin
        read_ok(ASbcs, value, "sbcs");
        met = value[21];
        while (value[21] && !failed) begin
          read_ok(ADmstatus, status, "dmstatus");
          read_ok(ASbcs, value, "sbcs");
          if (value[21] && (status[11] || status[17])) begin
            fail($sformatf("dmstatus 0x%08x: the core resumed during a system-bus access", status));
          end
        end
        sb_read_end(value);
      end
      wait_status(17, "allresumeack");
      if (!met) wait_cycles_or_end(200);
    end
    cfg.periph_wait_max = 0;
    if (!met) fail("premise: no system-bus read was in flight at the resume");
  endtask

  // No halt request reaches the core for QuietCycles while the module is locked.
  task expect_locked(string what);
    bit [31:0]   value;
    bit          slverr;
    int unsigned w;
    repeat (4) @(env.apb.vif.cb);
    read_ok(ADmstatus, value, "dmstatus");
    if (value[7]) fail($sformatf("%s: dmstatus.authenticated 1", what));
    apb_write(ADmcontrol, DmActive | DmHaltreq | DmNdmreset, slverr);
    if (!slverr) fail($sformatf("%s: dmcontrol write without PSLVERR", what));
    apb_read(AData0, value, slverr, w);
    if (!slverr) fail($sformatf("%s: data0 read without PSLVERR", what));
    for (int unsigned n = 0; n < QuietCycles && !env.scoreboard.done; n++) begin
      @(env.probe.cb);
      if (env.probe.cb.dbg_halt_req || env.probe.cb.dbg_halted) begin
        fail($sformatf("%s: a halt request reached the core", what));
        break;
      end
      if (env.probe.cb.dbg_ndmreset) begin
        fail($sformatf("%s: ndmreset requested", what));
        break;
      end
    end
  endtask

  task case_integration();
    bit [31:0] dpc;
    bit [31:0] value;
    wait_cycles_or_end(300);
    // Authentication input low: locked.
    env.ctrl.dbg_auth = 1'b0;
    expect_locked("not authenticated");
    env.ctrl.dbg_auth = 1'b1;
    repeat (4) @(env.apb.vif.cb);
    write_ok(ADmcontrol, DmActive, "dmactive");
    read_ok(ADmstatus, value, "dmstatus");
    if (!value[7]) fail("dmstatus.authenticated 0 with the authentication input high");
    // Debug disabled while running: locked, and no halt reaches the core.
    env.ctrl.dbg_disable = 1'b1;
    expect_locked("debug disabled");
    env.ctrl.dbg_disable = 1'b0;
    repeat (4) @(env.apb.vif.cb);
    write_ok(ADmcontrol, DmActive, "dmactive");
    // Debug disabled while halted: the core is released at dpc.
    halt();
    check_halt(3'd3, dpc);
    env.scoreboard.expect_pc = dpc;
    env.scoreboard.expect_pc_valid = 1'b1;
    env.ctrl.dbg_disable = 1'b1;
    for (int unsigned n = 0; n < ReleaseCycles && env.probe.cb.dbg_halted; n++) begin
      @(env.probe.cb);
    end
    if (env.probe.cb.dbg_halted) fail("the core stays halted with debug disabled");
    expect_locked("debug disabled after a halt");
    env.ctrl.dbg_disable = 1'b0;
    repeat (4) @(env.apb.vif.cb);
    write_ok(ADmcontrol, DmActive, "dmactive");
  endtask

  // After the program's end: the ndmreset request output follows dmcontrol.ndmreset (with
  // halt-on-reset set, so that the core halts after the reset).
  task ndmreset_output();
    bit seen;
    if (env.probe.cb.dbg_ndmreset) fail("ndmreset output high before the request");
    write_ok(ADmcontrol, DmActive | DmSetresethaltreq, "setresethaltreq");
    write_ok(ADmcontrol, DmActive | DmNdmreset, "ndmreset");
    seen = 1'b0;
    for (int unsigned n = 0; n < 8 && !seen; n++) begin
      @(env.apb.vif.cb);
      seen = env.probe.cb.dbg_ndmreset;
    end
    if (!seen) fail("the ndmreset output did not follow dmcontrol.ndmreset");
    write_ok(ADmcontrol, DmActive, "ndmreset clear");
    repeat (4) @(env.apb.vif.cb);
    if (env.probe.cb.dbg_ndmreset) fail("the ndmreset output stays high after the clear");
    wait_status(9, "allhalted after ndmreset");
  endtask

  // One dmstatus read must show one state: unavailable, running or halted.
  function void check_status_word(bit [31:0] value, string what);
    bit halted;
    bit running;
    bit unavail;
    halted = value[9] || value[8];
    running = value[11] || value[10];
    unavail = value[13] || value[12];
    if ((halted && running) || (unavail && (halted || running))) begin
      fail($sformatf("%s: dmstatus 0x%08x mixes two states", what, value));
    end
  endfunction

  task status_word_resets();
    bit [31:0] value;
    int unsigned mixed_free;
    mixed_free = 0;
    write_ok(ADmcontrol, DmActive | DmSetresethaltreq, "setresethaltreq");
    for (int unsigned i = 0; i < StatusResets && !failed; i++) begin
      write_ok(ADmcontrol, DmActive | DmNdmreset, "ndmreset");
      write_ok(ADmcontrol, DmActive, "ndmreset release");
      for (int unsigned n = 0; n < StatusReads && !failed; n++) begin
        read_ok(ADmstatus, value, "dmstatus");
        check_status_word(value, $sformatf("core reset %0d, read %0d", i, n));
        mixed_free++;
      end
      wait_status(9, "allhalted after the core reset");
    end
    write_ok(ADmcontrol, DmActive | DmAckhavereset | DmClrresethaltreq, "ackhavereset");
    $display("ib_tb: status word: %0d dmstatus reads over %0d core resets", mixed_free,
             StatusResets);
  endtask

  virtual task run();
    bit ok;
    scratch = cfg.dma_base;
    foreach (scratch_model[i]) scratch_model[i] = '0;
    start_program(ok);
    if (ok) begin
      ib_model_add_volatile(cfg.dma_base, cfg.dma_bytes);
      env.host.dma_base = cfg.dma_base + ScratchBytes;
      env.host.dma_bytes = cfg.dma_bytes - ScratchBytes;
      env.host.dma_outstanding = 4;
      env.host.dma_error_pct = 3;
      env.host.dma_on = 1'b1;
      write_ok(ADmcontrol, DmActive, "dmactive");
      if ($test$plusargs("dbg_no_amo")) amo_off();
      case (dbg_case)
        "dmactive_read": case_dmactive_read();
        "module_reset": case_module_reset();
        "reset_tag": case_reset_tag();
        "resume_sysbus": case_resume_sysbus();
        "integration": case_integration();
        "status_word": ;
        default: fail($sformatf("unknown +dbg_case=%s", dbg_case));
      endcase
      wait_end();
      if (dbg_case == "integration" && !failed) ndmreset_output();
      if (dbg_case == "status_word" && !failed) status_word_resets();
      env.host.dma_on = 1'b0;
      drain();
      if (dbg_case == "integration" || dbg_case == "status_word") env.mem_cmp.compare_tcm = 1'b0;
      memory_check();
    end
    check_end();
    report();
  endtask
endclass
