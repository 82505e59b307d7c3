// ib_test_debug: bring-up of the debug module over the APB4 port while a program (+elf) runs
// (doc/debug.rst). The core is halted by haltreq; the test reads dcsr (cause 3), dpc and every
// GPR the program has written, writes a GPR and dscratch0 and reads them back, restores the
// GPR, accesses memory over the system bus (word, halfword and byte writes and reads of a free
// DTCM word, ITCM words with auto-increment, an unmapped address that must fail, a misaligned
// access), single-steps one instruction, halts on triggers (execute at dpc, a NAPOT range
// chained with an execute address, a store to tohost) and on an ebreak written into free
// ITCM, and resumes; the program must then end as usual. Last, ndmreset with halt-on-reset
// must halt the core before its first instruction, and dmactive = 0 must reset the module.
// While halted, mcycle must count with dcsr.stopcount 0 and stop with 1.
// Expected values: GPRs from the records the reference model checked, ITCM words from the
// model's image, memory words from what the test wrote, dpc from the PC of the next record.
// Reported: debug_abstract_read_dbg_cycles (access-phase cycles of one command that reads a
// register) and debug_halt_latency_cycles (core cycles from haltreq reaching the core to
// halted, from the probe port).
class ib_test_debug extends ib_test_base;
  localparam bit [11:0] AData0 = 12'h010;
  localparam bit [11:0] ADmcontrol = 12'h040;
  localparam bit [11:0] ADmstatus = 12'h044;
  localparam bit [11:0] AAbstractcs = 12'h058;
  localparam bit [11:0] ACommand = 12'h05C;
  localparam bit [11:0] ASbcs = 12'h0E0;
  localparam bit [11:0] ASbaddress0 = 12'h0E4;
  localparam bit [11:0] ASbdata0 = 12'h0F0;
  localparam bit [11:0] AHaltsum0 = 12'h100;
  localparam bit [11:0] AUnmapped = 12'h7F0;
  localparam bit [31:0] DmActive = 32'h0000_0001;
  localparam bit [31:0] DmHaltreq = 32'h8000_0000;
  localparam bit [31:0] DmResumereq = 32'h4000_0000;
  localparam bit [31:0] CmdRead = 32'h0022_0000;  // aarsize 2, transfer
  localparam bit [31:0] CmdWrite = 32'h0023_0000;  // aarsize 2, transfer, write
  localparam bit [15:0] RegGpr0 = 16'h1000;
  localparam bit [15:0] RegDcsr = 16'h07B0;
  localparam bit [15:0] RegDpc = 16'h07B1;
  localparam bit [15:0] RegDscratch0 = 16'h07B2;
  localparam bit [15:0] RegTselect = 16'h07A0;
  localparam bit [15:0] RegTdata1 = 16'h07A1;
  localparam bit [15:0] RegTdata2 = 16'h07A2;
  localparam bit [15:0] RegTinfo = 16'h07A4;
  localparam bit [31:0] T1Dmode = 32'h0800_0000;
  localparam bit [31:0] T1ActionDbg = 32'h0000_1000;
  localparam bit [31:0] T1Chain = 32'h0000_0800;
  localparam bit [31:0] T1MatchNapot = 32'h0000_0080;
  localparam bit [31:0] T1M = 32'h0000_0040;
  localparam bit [31:0] T1Store = 32'h0000_0002;
  localparam bit [31:0] T1Execute = 32'h0000_0004;
  localparam bit [31:0] DmNdmreset = 32'h0000_0002;
  localparam bit [31:0] DmSetresethaltreq = 32'h0000_0008;
  localparam bit [31:0] DmClrresethaltreq = 32'h0000_0004;
  localparam bit [31:0] DmAckhavereset = 32'h1000_0000;
  localparam bit [31:0] DcsrEbreakm = 32'h0000_8000;
  localparam bit [31:0] DcsrStopcount = 32'h0000_0400;
  localparam bit [15:0] RegMcycle = 16'h0B00;
  localparam bit [31:0] InstrEbreak = 32'h0010_0073;
  localparam longint unsigned ResetHaltLimit = 200000;
  localparam int unsigned SbReadonaddr = 20;
  localparam int unsigned SbAccessLsb = 17;
  localparam int unsigned SbAutoinc = 16;
  localparam int unsigned SbReadondata = 15;
  localparam int unsigned PollLimit = 200;
  localparam longint unsigned HaltAfterRetired = 40;

  int unsigned abstract_read_cycles;
  int unsigned halt_latency;

  function new(ib_env env);
    super.new(env);
    abstract_read_cycles = 0;
    halt_latency = 0;
  endfunction

  // Core cycles from the first halt request at the core to the core in debug mode.
  task measure_halt();
    int unsigned n;
    while (!env.probe.cb.dbg_halt_req) @(env.probe.cb);
    n = 0;
    while (!env.probe.cb.dbg_halted) begin
      @(env.probe.cb);
      n++;
    end
    halt_latency = n;
  endtask

  // ---------------------------------------------------------------------------------------------
  // APB4 steps
  // ---------------------------------------------------------------------------------------------
  task apb_write(bit [11:0] addr, bit [31:0] data, output bit slverr);
    bit [31:0]   rdata;
    bit          timeout;
    int unsigned wait_cycles;
    env.apb.transfer(1'b1, addr, data, 4'hF, rdata, slverr, timeout, wait_cycles);
    if (timeout) fail($sformatf("APB write 0x%03x: no PREADY", addr));
  endtask

  task apb_read(bit [11:0] addr, output bit [31:0] data, output bit slverr,
                output int unsigned wait_cycles);
    bit timeout;
    env.apb.transfer(1'b0, addr, 32'd0, 4'h0, data, slverr, timeout, wait_cycles);
    if (timeout) fail($sformatf("APB read 0x%03x: no PREADY", addr));
  endtask

  task write_ok(bit [11:0] addr, bit [31:0] data, string what);
    bit slverr;
    apb_write(addr, data, slverr);
    if (slverr) fail($sformatf("%s: APB write 0x%03x = 0x%08x got PSLVERR", what, addr, data));
  endtask

  task read_ok(bit [11:0] addr, output bit [31:0] data, input string what);
    bit          slverr;
    int unsigned wait_cycles;
    apb_read(addr, data, slverr, wait_cycles);
    if (slverr) fail($sformatf("%s: APB read 0x%03x got PSLVERR", what, addr));
  endtask

  // Abstract register read and write; a failure fails the test.
  task reg_read(bit [15:0] regno, output bit [31:0] value);
    bit          slverr;
    bit          timeout;
    bit [31:0]   rdata;
    int unsigned wait_cycles;
    env.apb.transfer(1'b1, ACommand, CmdRead | 32'(regno), 4'hF, rdata, slverr, timeout,
                     wait_cycles);
    if (timeout) fail($sformatf("abstract read of regno 0x%04x: no PREADY", regno));
    if (abstract_read_cycles == 0) abstract_read_cycles = wait_cycles;
    read_ok(AAbstractcs, rdata, "abstractcs");
    if (slverr) begin
      fail($sformatf("abstract read of regno 0x%04x got PSLVERR (abstractcs 0x%08x)", regno, rdata
           ));
    end
    if (rdata[12] || rdata[10:8] != 0) begin
      fail($sformatf("abstract read of regno 0x%04x: abstractcs 0x%08x", regno, rdata));
    end
    read_ok(AData0, value, "data0");
  endtask

  task reg_write(bit [15:0] regno, bit [31:0] value);
    bit slverr;
    write_ok(AData0, value, "data0");
    apb_write(ACommand, CmdWrite | 32'(regno), slverr);
    if (slverr) fail($sformatf("abstract write of regno 0x%04x got PSLVERR", regno));
  endtask

  task wait_status(int unsigned bit_index, string what);
    bit [31:0] status;
    for (int unsigned i = 0; i < PollLimit; i++) begin
      read_ok(ADmstatus, status, "dmstatus");
      if (status[bit_index]) return;
    end
    fail($sformatf("dmstatus: %s not seen within %0d reads", what, PollLimit));
  endtask

  // ---------------------------------------------------------------------------------------------
  // System bus
  // ---------------------------------------------------------------------------------------------
  function bit [31:0] sbcs_value(int unsigned size_log2, bit readonaddr, bit autoinc,
                                 bit readondata);
    bit [31:0] v;
    v = '0;
    v[SbAccessLsb+:3] = 3'(size_log2);
    v[SbReadonaddr] = readonaddr;
    v[SbAutoinc] = autoinc;
    v[SbReadondata] = readondata;
    return v;
  endfunction

  task sb_write(bit [31:0] addr, int unsigned size_log2, bit [31:0] data);
    write_ok(ASbcs, sbcs_value(size_log2, 1'b0, 1'b0, 1'b0), "sbcs");
    write_ok(ASbaddress0, addr, "sbaddress0");
    write_ok(ASbdata0, data, $sformatf("system-bus write of 0x%08x", addr));
  endtask

  task sb_read(bit [31:0] addr, int unsigned size_log2, output bit [31:0] data);
    write_ok(ASbcs, sbcs_value(size_log2, 1'b1, 1'b0, 1'b0), "sbcs");
    write_ok(ASbaddress0, addr, $sformatf("system-bus read of 0x%08x", addr));
    read_ok(ASbdata0, data, "sbdata0");
  endtask

  task check_sberror(bit [2:0] expected, string what);
    bit [31:0] sbcs;
    read_ok(ASbcs, sbcs, "sbcs");
    if (sbcs[14:12] != expected) begin
      fail($sformatf("%s: sberror %0d, expected %0d", what, sbcs[14:12], expected));
    end
    write_ok(ASbcs, 32'h0000_7000, "sbcs error clear");
  endtask

  task memory_checks();
    bit [31:0] scratch;
    bit [31:0] value;
    bit [31:0] expected;
    bit        slverr;
    scratch = ib_tb_cfg::DtcmBase + cfg.dtcm_bytes - 4;
    sb_write(scratch, 2, 32'h1234_5678);
    sb_read(scratch, 2, value);
    if (value != 32'h1234_5678) fail($sformatf("DTCM word read 0x%08x", value));
    sb_write(scratch + 1, 0, 32'h0000_00AB);
    sb_write(scratch + 2, 1, 32'h0000_CDEF);
    sb_read(scratch, 2, value);
    if (value != 32'hCDEF_AB78) fail($sformatf("DTCM word after byte and halfword 0x%08x", value));
    sb_read(scratch + 3, 0, value);
    if (value != 32'h0000_00CD) fail($sformatf("DTCM byte read 0x%08x", value));
    sb_read(scratch + 2, 1, value);
    if (value != 32'h0000_CDEF) fail($sformatf("DTCM halfword read 0x%08x", value));
    // ITCM words with auto-increment and read-on-data
    write_ok(ASbcs, sbcs_value(2, 1'b1, 1'b1, 1'b1), "sbcs");
    write_ok(ASbaddress0, cfg.boot_addr, "sbaddress0");
    for (int unsigned i = 0; i < 3; i++) begin
      read_ok(ASbdata0, value, "sbdata0");
      expected = ib_model_image_read(cfg.boot_addr + 4 * i);
      if (value != expected) begin
        fail($sformatf("ITCM word %0d read 0x%08x, image 0x%08x", i, value, expected));
      end
    end
    read_ok(ASbaddress0, value, "sbaddress0");
    if (value != cfg.boot_addr + 16) begin
      fail($sformatf(
           "sbaddress0 after four reads 0x%08x, expected 0x%08x", value, cfg.boot_addr + 16));
    end
    // An unmapped address and a misaligned word
    write_ok(ASbcs, sbcs_value(2, 1'b1, 1'b0, 1'b0), "sbcs");
    apb_write(ASbaddress0, 32'h0000_0100, slverr);
    if (!slverr) fail("system-bus read of an unmapped address without PSLVERR");
    check_sberror(3'd2, "unmapped read");
    write_ok(ASbcs, sbcs_value(2, 1'b1, 1'b0, 1'b0), "sbcs");
    apb_write(ASbaddress0, scratch + 2, slverr);
    if (!slverr) fail("misaligned system-bus read without PSLVERR");
    check_sberror(3'd3, "misaligned read");
  endtask

  // ---------------------------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------------------------
  task debug_sequence();
    bit [31:0]       value;
    bit [31:0]       dcsr;
    bit [31:0]       dpc;
    bit [31:0]       saved;
    bit              slverr;
    int unsigned     wait_cycles;
    longint unsigned records;
    while (env.scoreboard.retired < HaltAfterRetired && !env.scoreboard.done) @(env.ctrl.cb);
    if (env.scoreboard.done) begin
      fail("the program ended before the halt request");
      return;
    end
    write_ok(ADmcontrol, DmActive, "dmactive");
    write_ok(ADmcontrol, DmActive | DmHaltreq, "haltreq");
    wait_status(9, "allhalted");
    write_ok(ADmcontrol, DmActive, "haltreq clear");
    read_ok(AHaltsum0, value, "haltsum0");
    if (value != 32'd1) fail($sformatf("haltsum0 0x%08x while halted", value));
    records = env.scoreboard.records;
    repeat (50) @(env.ctrl.cb);
    if (env.scoreboard.records != records) fail("instructions retired while halted");
    // Register access
    reg_read(RegDcsr, dcsr);
    if (dcsr[31:28] != 4'd4 || dcsr[8:6] != 3'd3)
      fail($sformatf("dcsr 0x%08x after haltreq", dcsr));
    reg_read(RegDpc, dpc);
    for (int unsigned r = 0; r < 32; r++) begin
      reg_read(RegGpr0 + 16'(r), value);
      if (r == 0 && value != 0) fail($sformatf("x0 read 0x%08x", value));
      if (r != 0 && env.scoreboard.gpr_written[r] && value != env.scoreboard.gpr[r]) begin
        fail($sformatf(
             "x%0d read 0x%08x, checked records wrote 0x%08x", r, value, env.scoreboard.gpr[r]));
      end
    end
    reg_read(RegGpr0 + 16'd5, saved);
    reg_write(RegGpr0 + 16'd5, 32'hA5A5_0001);
    reg_read(RegGpr0 + 16'd5, value);
    if (value != 32'hA5A5_0001) fail($sformatf("x5 after write 0x%08x", value));
    reg_write(RegGpr0 + 16'd5, saved);
    reg_write(RegDscratch0, 32'h0BAD_F00D);
    reg_read(RegDscratch0, value);
    if (value != 32'h0BAD_F00D) fail($sformatf("dscratch0 after write 0x%08x", value));
    // A CSR that does not exist: cmderr 3, then cleared
    apb_write(ACommand, CmdRead | 32'h0000_0FFF, slverr);
    if (!slverr) fail("abstract read of CSR 0xFFF without PSLVERR");
    read_ok(AAbstractcs, value, "abstractcs");
    if (value[10:8] != 3'd3) fail($sformatf("cmderr %0d after a missing CSR", value[10:8]));
    write_ok(AAbstractcs, 32'h0000_0700, "cmderr clear");
    // An unmapped debug register
    apb_read(AUnmapped, value, slverr, wait_cycles);
    if (!slverr) fail("read of an unmapped debug register without PSLVERR");
    memory_checks();
    stopcount_check(dcsr);
    // Single step
    records = env.scoreboard.records;
    reg_write(RegDcsr, dcsr | 32'h0000_0004);
    write_ok(ADmcontrol, DmActive | DmResumereq, "resumereq (step)");
    wait_status(17, "allresumeack after the step");
    wait_status(9, "allhalted after the step");
    if (env.scoreboard.records != records + 1) begin
      fail($sformatf("single step gave %0d records", env.scoreboard.records - records));
    end else if (env.scoreboard.last_pc != dpc) begin
      fail($sformatf("stepped instruction at 0x%08x, dpc was 0x%08x", env.scoreboard.last_pc, dpc));
    end
    reg_read(RegDcsr, value);
    if (value[8:6] != 3'd4) fail($sformatf("dcsr 0x%08x after a step", value));
    reg_write(RegDcsr, value & ~32'h0000_0004);
    trigger_checks();
    ebreak_check();
    write_ok(ADmcontrol, DmActive | DmResumereq, "resumereq");
    wait_status(17, "allresumeack");
  endtask


  // mcycle counts in debug mode unless dcsr.stopcount is set.
  task stopcount_check(bit [31:0] dcsr);
    bit [31:0] first;
    bit [31:0] second;
    reg_read(RegMcycle, first);
    repeat (100) @(env.ctrl.cb);
    reg_read(RegMcycle, second);
    if (second == first) fail("mcycle stopped in debug mode with stopcount 0");
    reg_write(RegDcsr, dcsr | DcsrStopcount);
    reg_read(RegMcycle, first);
    repeat (100) @(env.ctrl.cb);
    reg_read(RegMcycle, second);
    if (second != first) begin
      fail($sformatf("mcycle moved from 0x%08x to 0x%08x with stopcount 1", first, second));
    end
    reg_write(RegDcsr, dcsr);
  endtask

  // dmactive = 0 resets the module: registers other than dmcontrol are refused until it is 1
  // again, and data0 reads 0 then.
  task dmactive_check();
    bit [31:0]   value;
    bit          slverr;
    int unsigned wait_cycles;
    write_ok(AData0, 32'h1234_5678, "data0");
    write_ok(ADmcontrol, 32'd0, "dmactive 0");
    apb_read(AData0, value, slverr, wait_cycles);
    if (!slverr) fail("data0 read with dmactive 0 without PSLVERR");
    write_ok(ADmcontrol, DmActive, "dmactive 1");
    read_ok(AData0, value, "data0");
    if (value != 0) fail($sformatf("data0 0x%08x after dmactive 0", value));
  endtask

  // ebreak into debug mode: an ebreak written over the system bus into the last ITCM word
  // (outside the program image), dpc pointed at it, dcsr.ebreakm set; the resume must halt at
  // once with cause 1 and dpc at the ebreak. dpc and dcsr are then restored.
  task ebreak_check();
    bit [31:0] spot;
    bit [31:0] dpc;
    bit [31:0] dcsr;
    bit [31:0] value;
    spot = ib_tb_cfg::ItcmBase + cfg.itcm_bytes - 4;
    if (ib_model_image_read(spot) != 0) begin
      fail($sformatf("ebreak check: 0x%08x is part of the program image", spot));
      return;
    end
    reg_read(RegDpc, dpc);
    reg_read(RegDcsr, dcsr);
    sb_write(spot, 2, InstrEbreak);
    reg_write(RegDpc, spot);
    reg_write(RegDcsr, dcsr | DcsrEbreakm);
    resume_to_halt(1'b1, 3'd1, "ebreak");
    reg_read(RegDpc, value);
    if (value != spot) fail($sformatf("ebreak: dpc 0x%08x, expected 0x%08x", value, spot));
    reg_write(RegDpc, dpc);
    reg_write(RegDcsr, dcsr & ~DcsrEbreakm);
  endtask

  // Halt-on-reset through ndmreset, after the program has ended: the core domain is reset
  // with the halt-on-reset request set; the core must halt before its first instruction
  // (cause 5, dpc = boot address) with allhavereset set until ackhavereset.
  task reset_halt_check();
    bit [31:0]       value;
    longint unsigned limit;
    write_ok(ADmcontrol, DmActive | DmSetresethaltreq, "setresethaltreq");
    write_ok(ADmcontrol, DmActive | DmNdmreset, "ndmreset");
    write_ok(ADmcontrol, DmActive, "ndmreset release");
    limit = env.cycle() + ResetHaltLimit;
    do begin
      read_ok(ADmstatus, value, "dmstatus");
    end while (!value[9] && env.cycle() < limit);
    if (!value[9]) begin
      fail($sformatf("halt-on-reset: not halted %0d cycles after ndmreset", ResetHaltLimit));
      return;
    end
    if (!value[19]) fail($sformatf("halt-on-reset: dmstatus 0x%08x without allhavereset", value));
    reg_read(RegDcsr, value);
    if (value[8:6] != 3'd5) fail($sformatf("halt-on-reset: dcsr 0x%08x, expected cause 5", value));
    reg_read(RegDpc, value);
    if (value != cfg.boot_addr) begin
      fail($sformatf("halt-on-reset: dpc 0x%08x, expected 0x%08x", value, cfg.boot_addr));
    end
    write_ok(ADmcontrol, DmActive | DmAckhavereset | DmClrresethaltreq, "ackhavereset");
    read_ok(ADmstatus, value, "dmstatus");
    if (value[19]) fail("halt-on-reset: allhavereset still set after ackhavereset");
  endtask

  // Resume and expect a halt with the given cause, with no instruction retired if at_once.
  task resume_to_halt(bit at_once, bit [2:0] cause, string what);
    longint unsigned records;
    bit [31:0]       value;
    records = env.scoreboard.records;
    write_ok(ADmcontrol, DmActive | DmResumereq, "resumereq");
    wait_status(17, {"allresumeack, ", what});
    wait_status(9, {"allhalted, ", what});
    if (at_once && env.scoreboard.records != records) begin
      fail($sformatf("%s: %0d records before the halt", what, env.scoreboard.records - records));
    end
    reg_read(RegDcsr, value);
    if (value[8:6] != cause) begin
      fail($sformatf("%s: dcsr 0x%08x, expected cause %0d", what, value, cause));
    end
  endtask

  // Triggers with action 1 (debug mode): an execute trigger at dpc, a chain of a NAPOT range
  // and an execute address, and a store trigger on tohost that halts before the program ends.
  task trigger_checks();
    bit [31:0] dpc;
    bit [31:0] value;
    reg_read(RegTinfo, value);
    if (value != 32'h0100_0040) fail($sformatf("tinfo 0x%08x", value));
    reg_read(RegDpc, dpc);
    reg_write(RegTselect, 32'd0);
    reg_write(RegTdata1, T1Dmode | T1ActionDbg | T1M | T1Execute);
    reg_write(RegTdata2, dpc);
    reg_read(RegTdata1, value);
    if (value[31:28] != 4'd6 || value != (32'h6000_0000 | T1Dmode | T1ActionDbg | T1M |
                                          T1Execute)) begin
      fail($sformatf("tdata1 read 0x%08x", value));
    end
    resume_to_halt(1'b1, 3'd2, "execute trigger");
    reg_read(RegDpc, value);
    if (value != dpc) fail($sformatf("execute trigger: dpc 0x%08x, expected 0x%08x", value, dpc));
    reg_read(RegTdata1, value);
    if (!value[22]) fail("execute trigger: hit0 not set");
    // Chain: trigger 0 NAPOT over the ITCM, trigger 1 the address dpc
    reg_write(RegTdata1, T1Dmode | T1ActionDbg | T1Chain | T1MatchNapot | T1M | T1Execute);
    reg_write(RegTdata2, ib_tb_cfg::ItcmBase | (cfg.itcm_bytes / 2 - 1));
    reg_write(RegTselect, 32'd1);
    reg_write(RegTdata1, T1Dmode | T1ActionDbg | T1M | T1Execute);
    reg_write(RegTdata2, dpc);
    resume_to_halt(1'b1, 3'd2, "chained trigger");
    // Store to tohost: triggers 0 and 1 off, trigger 2 on the tohost store
    reg_write(RegTdata1, 32'd0);
    reg_write(RegTselect, 32'd0);
    reg_write(RegTdata1, 32'd0);
    reg_write(RegTselect, 32'd2);
    reg_write(RegTdata1, T1Dmode | T1ActionDbg | T1M | T1Store);
    reg_write(RegTdata2, cfg.tohost_addr);
    resume_to_halt(1'b0, 3'd2, "store trigger");
    if (env.scoreboard.done) fail("store trigger: the tohost store retired");
    reg_write(RegTdata1, 32'd0);
  endtask

  virtual task run();
    bit ok;
    start_program(ok);
    if (ok) begin
      fork
        measure_halt();
      join_none
      debug_sequence();
      wait_end();
      if (!failed && env.scoreboard.done && !env.scoreboard.failed) begin
        reset_halt_check();
        dmactive_check();
      end
    end
    check_end();
    // The specification states no target for these figures (make bench lists them).
    if (ok) begin
      $display("debug_halt_latency_cycles: %0d (no target stated) measured", halt_latency);
      $display("debug_abstract_read_dbg_cycles: %0d (no target stated) measured",
               abstract_read_cycles);
    end
    report();
  endtask
endclass
