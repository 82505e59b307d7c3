// ib_test_debug_ops: debug operations over the APB4 port while dv/tests/cases/debug_target.S
// runs from TCM under the reference-model checker and the host keeps random DMA running in the
// upper part of the DMA window (doc/debug.rst). +dbg_no_amo first clears the program's AMO
// switch over the system bus. +dbg_case= chooses the case:
//   halts     haltreq at random points (and while the core sleeps in wfi) until the program
//             ends; at each halt: nothing retires, dmstatus and haltsum0, dcsr.cause 3, every
//             GPR against the checked records; the first record after each resume must be at
//             dpc (an interrupt record: its mepc), so that the halt lost and repeated nothing.
//   regs      every GPR written with its own value and read back, then restored; CSRs (mscratch,
//             dscratch0/1, dpc bit 0, dcsr fields and the prv WARL, tselect limit, tdata3,
//             tinfo), data1, hartinfo, abstractcs; every abstract-command error (cmderr 2, 3,
//             a command ignored while cmderr is set, W1C), then a command and a system-bus
//             access while running (cmderr 4, sberror 7); resumereq with haltreq is ignored.
//   sysbus    writes and reads of 8, 16 and 32 bits with auto-increment and read-on-data into
//             free DTCM (the lower part of the DMA window), checked against a byte model of
//             what was written; ITCM halfwords against the image; sbaccess 3 and 4 (sberror 4),
//             a misaligned halfword (3), an access refused while sberror is set.
//   sbbusy    a system-bus read of the peripheral port with long wait states: sbbusy after the
//             transfer, an access while busy (sbbusyerror, PSLVERR), refused while sbbusyerror
//             is set, W1C; an abstract command while the read is in flight (cmderr 1, busy).
//   steps     single steps with stepie 0 and 1: 24 steps from a halt, the step of an ecall (the
//             core halts at the handler, dpc = mtvec), steps of the wfi with the timer interrupt
//             pending and then enabled (with stepie 0 no interrupt is taken, with stepie 1 the
//             step halts at the handler with the interrupt record).
//   triggers  action 1 triggers of each kind and match: execute (equal, >=, <, NAPOT), load
//             and store address (each match), store data (equal, >=, NAPOT, <), a chain of two
//             store-address triggers, and a trigger with only u set that must not fire in M-mode.
//             At each halt: cause 2, hit0, then the instruction is stepped with the triggers off
//             and its record must satisfy the condition; no record since the resume may.
//   trigger_amo  an execute trigger on the AMO (the AMO must not have written when the core
//             halts; doc/known-issues.rst names the deviation).
//   reset_dbg the debug domain reset alone during a system-bus write while the core is
//             halted: the core stays halted, data0 reads 0, and the program resumes unaffected.
//   stoptime  after the program's end: the time CSR counts while halted with dcsr.stoptime 0,
//             holds with 1 and counts again after the resume.
//   reset_core the core domain reset alone (rst_ni) during an abstract command (busy clears,
//             cmderr 0 or 4, dmstatus unavailable) with halt-on-reset set: cause 5 at the boot
//             address, allhavereset until ackhavereset, then the reloaded program runs to its
//             end (the TCMs keep their contents through a core reset: the reloaded model takes
//             the DMA window, outside the image, from the DTCM).
// Expected values come from the reference model (records), from the test's own byte and
// register models and from doc/debug.rst. Covergroups: halt cause x instruction kind at dpc x
// slot of the last retirement; trigger kind x match; abstract command kind x result.
class ib_test_debug_ops extends ib_test_debug;
  localparam bit [11:0] AData1 = 12'h014;
  localparam bit [11:0] AHartinfo = 12'h048;
  localparam bit [31:0] CmdTransfer = 32'h0002_0000;
  localparam bit [31:0] CmdSize32 = 32'h0020_0000;
  localparam bit [31:0] CmdPostexec = 32'h0004_0000;
  localparam bit [31:0] CmdPostinc = 32'h0008_0000;
  localparam bit [15:0] RegMscratch = 16'h0340;
  localparam bit [15:0] RegMtvec = 16'h0305;
  localparam bit [15:0] RegMip = 16'h0344;
  localparam bit [15:0] RegMstatus = 16'h0300;
  localparam int unsigned IrqMTimer = 7;
  localparam int unsigned MstatusMie = 3;
  localparam bit [15:0] RegDscratch1 = 16'h07B3;
  localparam bit [15:0] RegTdata3 = 16'h07A3;
  localparam bit [15:0] RegMvendorid = 16'h0F11;
  localparam bit [31:0] DcsrStep = 32'h0000_0004;
  localparam bit [31:0] DcsrStepie = 32'h0000_0800;
  localparam bit [31:0] DcsrStoptime = 32'h0000_0200;
  localparam bit [15:0] RegTime = 16'h0C01;
  localparam int unsigned DrainLimit = 20000;
  localparam bit [31:0] T1Select = 32'h0020_0000;
  localparam bit [31:0] T1U = 32'h0000_0008;
  localparam bit [31:0] T1Load = 32'h0000_0001;
  localparam bit [31:0] DataMark = 32'h5A5A_1234;
  localparam int unsigned ScratchBytes = 256;  // lower part of the DMA window, no DMA there
  localparam int unsigned MaxHalts = 40;
  localparam longint unsigned TriggerLimit = 200000;
  localparam int unsigned Triggers = 4;
  localparam int unsigned SlowPeriphWait = 200;  // below the peripheral timeout of 256 cycles
  localparam bit [31:0] SlowPeriphAddr = 32'h4000_0200;

  typedef enum int {
    KindAlu,
    KindBranch,
    KindLoad,
    KindStore,
    KindAmo,
    KindMulDiv,
    KindCsr,
    KindSystem,
    KindWfi
  } kind_e;
  typedef enum int {
    TrigExecute,
    TrigLoad,
    TrigStore,
    TrigData
  } trig_e;
  typedef enum int {
    CmdGprRead,
    CmdGprWrite,
    CmdCsrRead,
    CmdCsrWrite,
    CmdUnsupported,
    CmdNoTransfer,
    CmdBadRegno,
    CmdRunning,
    CmdWhileError
  } cmd_e;

  string       dbg_case;
  bit [31:0]   scratch;
  bit [7:0]    scratch_model[ScratchBytes];
  int unsigned kind_count[9];
  int unsigned halts_done;
  int unsigned wfi_halts;
  int unsigned triggers_fired;

  // Coverage samples
  int unsigned cv_cause;
  kind_e       cv_kind;
  bit          cv_slot;
  trig_e       cv_trig;
  int unsigned cv_match;
  cmd_e        cv_cmd;
  int unsigned cv_cmderr;

  covergroup cg_halt;
    cp_cause: coverpoint cv_cause {
      bins ebreak = {1};
      bins trigger = {2};
      bins haltreq = {3};
      bins step = {4};
      bins resethalt = {5};
    }
    cp_kind: coverpoint cv_kind {
      bins alu = {KindAlu};
      bins branch = {KindBranch};
      bins load = {KindLoad};
      bins store = {KindStore};
      bins amo = {KindAmo};
      bins muldiv = {KindMulDiv};
      bins csr = {KindCsr};
      bins system = {KindSystem};
      bins wfi = {KindWfi};
    }
    cp_slot: coverpoint cv_slot {bins slot0 = {0}; bins slot1 = {1};}
    x_halt: cross cp_cause, cp_kind, cp_slot;
  endgroup

  covergroup cg_trigger;
    cp_trig: coverpoint cv_trig {
      bins execute = {TrigExecute};
      bins load = {TrigLoad};
      bins store = {TrigStore};
      bins data = {TrigData};
    }
    cp_match: coverpoint cv_match {bins eq = {0}; bins napot = {1}; bins ge = {2}; bins lt = {3};}
    x_trigger: cross cp_trig, cp_match;
  endgroup

  covergroup cg_command;
    cp_cmd: coverpoint cv_cmd {
      bins gpr_read = {CmdGprRead};
      bins gpr_write = {CmdGprWrite};
      bins csr_read = {CmdCsrRead};
      bins csr_write = {CmdCsrWrite};
      bins unsupported = {CmdUnsupported};
      bins no_transfer = {CmdNoTransfer};
      bins bad_regno = {CmdBadRegno};
      bins running = {CmdRunning};
      bins while_error = {CmdWhileError};
    }
    cp_cmderr: coverpoint cv_cmderr {
      bins none = {0};
      bins busy = {1};
      bins not_supported = {2};
      bins exception = {3};
      bins halt_resume = {4};
    }
    x_command: cross cp_cmd, cp_cmderr;
  endgroup

  function new(ib_env env);
    super.new(env);
    dbg_case = "halts";
    void'($value$plusargs("dbg_case=%s", dbg_case));
    halts_done = 0;
    wfi_halts = 0;
    triggers_fired = 0;
    foreach (kind_count[i]) kind_count[i] = 0;
    cg_halt = new();
    cg_trigger = new();
    cg_command = new();
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------------------------
  function bit [31:0] symbol(string name);
    bit [31:0] addr;
    if (ib_model_symbol_prefix(name, 0, addr) == 0) begin
      fail($sformatf("the program has no symbol %s", name));
      return '0;
    end
    return addr;
  endfunction

  function bit [31:0] model_word(bit [31:0] addr);
    int unsigned w;
    void'(ib_model_read_word(addr, w));
    return w;
  endfunction

  // The instruction bits at pc (16 or 32 bits) from the model's memory
  function bit [31:0] instr_at(bit [31:0] pc);
    bit [31:0] lo;
    bit [31:0] hi;
    lo = model_word({pc[31:2], 2'b00});
    hi = model_word({pc[31:2], 2'b00} + 4);
    return pc[1] ? {hi[15:0], lo[31:16]} : lo;
  endfunction

  // The kind of the instruction, by an own decode of its major opcode (compressed by quadrant)
  function kind_e kind_of(bit [31:0] raw);
    if (raw[1:0] != 2'b11) begin
      case ({
        raw[1:0], raw[15:13]
      })
        5'b00_010, 5'b10_010: return KindLoad;
        5'b00_110, 5'b10_110: return KindStore;
        5'b01_001, 5'b01_101, 5'b01_110, 5'b01_111: return KindBranch;
        5'b10_100: begin
          if (raw[15:0] == 16'h9002) return KindSystem;
          if (raw[6:2] == 5'd0) return KindBranch;
          return KindAlu;
        end
        default: return KindAlu;
      endcase
    end
    case (raw[6:0])
      7'b0000011: return KindLoad;
      7'b0100011: return KindStore;
      7'b0101111: return KindAmo;
      7'b0110011: return (raw[31:25] == 7'd1) ? KindMulDiv : KindAlu;
      7'b1100011, 7'b1101111, 7'b1100111: return KindBranch;
      7'b1110011: begin
        if (raw == 32'h1050_0073) return KindWfi;
        return (raw[14:12] == 3'd0) ? KindSystem : KindCsr;
      end
      7'b0001111: return KindSystem;
      default: return KindAlu;
    endcase
  endfunction

  function void sample_halt(int unsigned cause, bit [31:0] dpc);
    cv_cause = cause;
    cv_kind = kind_of(instr_at(dpc));
    cv_slot = env.scoreboard.last_slot;
    kind_count[int'(cv_kind)]++;
    cg_halt.sample();
  endfunction

  // One abstract command: returns PSLVERR and cmderr (cleared afterwards), samples coverage.
  task command(bit [31:0] cmd, cmd_e kind, output bit slverr, output bit [2:0] cmderr);
    bit [31:0] cs;
    apb_write(ACommand, cmd, slverr);
    read_ok(AAbstractcs, cs, "abstractcs");
    if (cs[12]) fail($sformatf("abstractcs.busy still 1 after command 0x%08x", cmd));
    cmderr = cs[10:8];
    if (slverr != (cmderr != 0)) begin
      fail($sformatf("command 0x%08x: PSLVERR %0d with cmderr %0d", cmd, slverr, cmderr));
    end
    cv_cmd = kind;
    cv_cmderr = 32'(cmderr);
    cg_command.sample();
    if (cmderr != 0) write_ok(AAbstractcs, 32'h0000_0700, "cmderr clear");
  endtask

  task expect_cmderr(bit [31:0] cmd, cmd_e kind, bit [2:0] expected, string what);
    bit       slverr;
    bit [2:0] cmderr;
    command(cmd, kind, slverr, cmderr);
    if (cmderr != expected) begin
      fail($sformatf("%s: command 0x%08x gave cmderr %0d, expected %0d", what, cmd, cmderr, expected
           ));
    end
  endtask

  task rd(bit [15:0] regno, output bit [31:0] value);
    cv_cmd = (regno >= RegGpr0) ? CmdGprRead : CmdCsrRead;
    cv_cmderr = 0;
    cg_command.sample();
    reg_read(regno, value);
  endtask

  task wr(bit [15:0] regno, bit [31:0] value);
    cv_cmd = (regno >= RegGpr0) ? CmdGprWrite : CmdCsrWrite;
    cv_cmderr = 0;
    cg_command.sample();
    reg_write(regno, value);
  endtask

  task halt();
    write_ok(ADmcontrol, DmActive | DmHaltreq, "haltreq");
    wait_status(9, "allhalted");
    write_ok(ADmcontrol, DmActive, "haltreq clear");
  endtask

  // Resume at dpc: the checker then requires the first record to be at dpc.
  task resume(bit [31:0] dpc);
    env.scoreboard.expect_pc = dpc;
    env.scoreboard.expect_pc_valid = 1'b1;
    write_ok(ADmcontrol, DmActive | DmResumereq, "resumereq");
    wait_status(17, "allresumeack");
  endtask

  // The checks of every halt; returns dpc.
  task check_halt(bit [2:0] cause, output bit [31:0] dpc);
    longint unsigned records;
    bit [31:0]       value;
    bit [31:0]       dcsr;
    checker_first();
    records = env.scoreboard.records;
    read_ok(ADmstatus, value, "dmstatus");
    if (!value[9] || !value[8] || value[11] || value[10]) begin
      fail($sformatf("dmstatus 0x%08x while halted", value));
    end
    read_ok(AHaltsum0, value, "haltsum0");
    if (value != 32'd1) fail($sformatf("haltsum0 0x%08x while halted", value));
    if (env.probe.cb.core_sleep) fail("the core still sleeps in wfi while halted");
    rd(RegDcsr, dcsr);
    if (dcsr[8:6] != cause || dcsr[31:28] != 4'd4 || dcsr[1:0] != 2'd3) begin
      fail($sformatf("dcsr 0x%08x, expected cause %0d in M-mode", dcsr, cause));
    end
    rd(RegDpc, dpc);
    if (env.scoreboard.records != records) fail("instructions retired while halted");
    sample_halt(32'(cause), dpc);
    halts_done++;
  endtask

  // A failure of the checker is the test's first failure (later checks follow from it).
  function void checker_first();
    if (env.scoreboard.failed) fail(env.scoreboard.fail_msg);
  endfunction

  task check_gprs();
    bit [31:0] value;
    for (int unsigned r = 1; r < 32; r++) begin
      rd(RegGpr0 + 16'(r), value);
      if (env.scoreboard.gpr_written[r] && value != env.scoreboard.gpr[r]) begin
        fail($sformatf(
             "x%0d read 0x%08x, the checked records wrote 0x%08x", r, value, env.scoreboard.gpr[r]
             ));
      end
    end
  endtask

  task wait_cycles_or_end(int unsigned n);
    repeat (n) begin
      if (env.scoreboard.done || env.scoreboard.failed) return;
      @(env.ctrl.cb);
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // halts
  // ---------------------------------------------------------------------------------------------
  task case_halts();
    bit [31:0]   dpc;
    bit [31:0]   wfi_pc;
    longint unsigned irqs;
    bit          at_wfi;
    wfi_pc = symbol("ib_dbg_wfi");
    for (int unsigned n = 0; n < MaxHalts; n++) begin
      at_wfi = (n % 3 == 2);
      if (at_wfi) begin
        while (!env.probe.cb.core_sleep && !env.scoreboard.done && !env.scoreboard.failed) begin
          @(env.ctrl.cb);
        end
      end else begin
        wait_cycles_or_end($urandom_range(600, 30));
      end
      if (env.scoreboard.done || env.scoreboard.failed || failed) break;
      irqs = env.scoreboard.irqs;
      halt();
      check_halt(3'd3, dpc);
      if (at_wfi && env.scoreboard.irqs == irqs && env.scoreboard.last_pc == wfi_pc) begin
        wfi_halts++;
        if (dpc != wfi_pc + 4) begin
          fail($sformatf("halt in wfi: dpc 0x%08x, expected 0x%08x", dpc, wfi_pc + 4));
        end
      end
      check_gprs();
      resume(dpc);
    end
    if (wfi_halts == 0 && !failed) fail("no halt met the core asleep in wfi");
  endtask

  // ---------------------------------------------------------------------------------------------
  // regs
  // ---------------------------------------------------------------------------------------------
  task case_regs();
    bit [31:0] saved[32];
    bit [31:0] value;
    bit [31:0] dpc;
    bit [31:0] dcsr;
    bit [31:0] keep;
    bit        slverr;
    bit [2:0]  cmderr;
    longint unsigned records;
    wait_cycles_or_end(400);
    halt();
    check_halt(3'd3, dpc);
    // Every GPR: a value of its own, read back after all are written, then restored
    for (int unsigned r = 1; r < 32; r++) rd(RegGpr0 + 16'(r), saved[r]);
    for (int unsigned r = 0; r < 32; r++) wr(RegGpr0 + 16'(r), 32'hC0DE_0000 | (r * 32'h0101));
    for (int unsigned r = 0; r < 32; r++) begin
      rd(RegGpr0 + 16'(r), value);
      if (value != ((r == 0) ? 32'd0 : (32'hC0DE_0000 | (r * 32'h0101)))) begin
        fail($sformatf("x%0d read 0x%08x after its write", r, value));
      end
    end
    for (int unsigned r = 1; r < 32; r++) wr(RegGpr0 + 16'(r), saved[r]);
    check_gprs();
    // CSRs
    rd(RegMscratch, keep);
    wr(RegMscratch, 32'h1357_9BDF);
    rd(RegMscratch, value);
    if (value != 32'h1357_9BDF) fail($sformatf("mscratch 0x%08x after its write", value));
    wr(RegMscratch, keep);
    wr(RegDscratch0, 32'hD5C0_0000);
    wr(RegDscratch1, 32'hD5C1_1111);
    rd(RegDscratch0, value);
    if (value != 32'hD5C0_0000) fail($sformatf("dscratch0 0x%08x", value));
    rd(RegDscratch1, value);
    if (value != 32'hD5C1_1111) fail($sformatf("dscratch1 0x%08x", value));
    wr(RegDpc, dpc | 32'd1);
    rd(RegDpc, value);
    if (value != dpc)
      fail($sformatf("dpc 0x%08x after a write of 0x%08x (bit 0 reads 0)", value, dpc | 32'd1));
    wr(RegDpc, dpc);
    rd(RegDcsr, dcsr);
    // cause, debugver and nmip are read-only; prv 2 reads 0 (WARL)
    wr(RegDcsr, (dcsr & ~32'h0000_0003) | 32'h0000_01C2 | 32'hF000_0000);
    rd(RegDcsr, value);
    if (value[8:6] != dcsr[8:6] || value[31:28] != 4'd4 || value[1:0] != 2'd0) begin
      fail($sformatf("dcsr 0x%08x after a write of cause 7, debugver 15, prv 2", value));
    end
    wr(RegDcsr, dcsr);
    rd(RegDcsr, value);
    if (value != dcsr) fail($sformatf("dcsr 0x%08x after its restore to 0x%08x", value, dcsr));
    wr(RegTselect, 32'd1);
    wr(RegTselect, Triggers);
    rd(RegTselect, value);
    if (value != 32'd1) fail($sformatf("tselect %0d after a write of %0d", value, Triggers));
    wr(RegTselect, 32'd0);
    wr(RegTdata3, 32'hFFFF_FFFF);
    rd(RegTdata3, value);
    if (value != 0) fail($sformatf("tdata3 0x%08x", value));
    rd(RegTdata1, value);
    if (value != 32'h6000_0000) fail($sformatf("tdata1 0x%08x at reset", value));
    rd(RegTinfo, value);
    if (value != 32'h0100_0040) fail($sformatf("tinfo 0x%08x", value));
    write_ok(AData1, 32'h0DA7_A001, "data1");
    read_ok(AData1, value, "data1");
    if (value != 32'h0DA7_A001) fail($sformatf("data1 0x%08x", value));
    read_ok(AHartinfo, value, "hartinfo");
    if (value != 0) fail($sformatf("hartinfo 0x%08x", value));
    read_ok(AAbstractcs, value, "abstractcs");
    if (value != 32'h0000_0002) fail($sformatf("abstractcs 0x%08x idle", value));
    // Command errors
    expect_cmderr(32'h0100_0000 | CmdSize32 | CmdTransfer | 32'(RegGpr0), CmdUnsupported, 3'd2,
                  "cmdtype 1");
    expect_cmderr(32'h0030_0000 | CmdTransfer | 32'(RegGpr0), CmdUnsupported, 3'd2, "aarsize 3");
    expect_cmderr(32'h0010_0000 | CmdTransfer | 32'(RegGpr0), CmdUnsupported, 3'd2, "aarsize 1");
    expect_cmderr(CmdRead | CmdPostinc | 32'(RegGpr0), CmdUnsupported, 3'd2, "aarpostincrement");
    expect_cmderr(CmdRead | CmdPostexec | 32'(RegGpr0), CmdUnsupported, 3'd2, "postexec");
    write_ok(AData0, 32'h5555_AAAA, "data0");
    expect_cmderr(CmdSize32 | 32'(RegGpr0 + 16'd1), CmdNoTransfer, 3'd0, "transfer 0");
    read_ok(AData0, value, "data0");
    if (value != 32'h5555_AAAA)
      fail($sformatf("data0 0x%08x after a command without transfer", value));
    expect_cmderr(CmdRead | 32'h0000_1020, CmdBadRegno, 3'd3, "regno 0x1020");
    expect_cmderr(CmdRead | 32'h0000_C000, CmdBadRegno, 3'd3, "regno 0xC000");
    expect_cmderr(CmdWrite | 32'(RegMvendorid), CmdBadRegno, 3'd3, "write of mvendorid");
    // A command is ignored while cmderr is set; a W1C of 0 keeps cmderr
    rd(RegGpr0 + 16'd9, keep);
    apb_write(ACommand, CmdRead | 32'h0000_1020, slverr);
    write_ok(AAbstractcs, 32'h0000_0000, "cmderr write 0");
    read_ok(AAbstractcs, value, "abstractcs");
    if (value[10:8] != 3'd3) fail($sformatf("cmderr %0d after a W1C of 0", value[10:8]));
    write_ok(AData0, ~keep, "data0");
    command(CmdWrite | 32'(RegGpr0 + 16'd9), CmdWhileError, slverr, cmderr);
    if (!slverr || cmderr != 3'd3) begin
      fail($sformatf("command while cmderr 3: PSLVERR %0d, cmderr %0d", slverr, cmderr));
    end
    rd(RegGpr0 + 16'd9, value);
    if (value != keep) fail("a command written while cmderr was set changed x9");
    // resumereq with haltreq in the same write is ignored; haltreq again while halted too
    records = env.scoreboard.records;
    write_ok(ADmcontrol, DmActive | DmHaltreq | DmResumereq, "haltreq and resumereq");
    write_ok(ADmcontrol, DmActive, "haltreq clear");
    repeat (60) @(env.ctrl.cb);
    read_ok(ADmstatus, value, "dmstatus");
    if (!value[9] || env.scoreboard.records != records) begin
      fail("resumereq written with haltreq resumed the core");
    end
    // While running: cmderr 4 and sberror 7
    resume(dpc);
    expect_cmderr(CmdRead | 32'(RegGpr0 + 16'd1), CmdRunning, 3'd4, "command while running");
    write_ok(ASbcs, sbcs_value(2, 1'b1, 1'b0, 1'b0), "sbcs");
    apb_write(ASbaddress0, scratch, slverr);
    if (!slverr) fail("system-bus read while running without PSLVERR");
    check_sberror(3'd7, "system-bus read while running");
  endtask

  // ---------------------------------------------------------------------------------------------
  // sysbus
  // ---------------------------------------------------------------------------------------------
  task sb_fill(int unsigned size_log2, int unsigned offset, int unsigned count);
    bit [31:0] data;
    int unsigned bytes;
    bytes = 1 << size_log2;
    write_ok(ASbcs, sbcs_value(size_log2, 1'b0, 1'b1, 1'b0), "sbcs");
    write_ok(ASbaddress0, scratch + offset, "sbaddress0");
    for (int unsigned i = 0; i < count; i++) begin
      data = $urandom();
      write_ok(ASbdata0, data, $sformatf("system-bus write of %0d bytes", bytes));
      for (int unsigned b = 0; b < bytes; b++) scratch_model[offset+i*bytes+b] = data[8*b+:8];
    end
    check_sbaddress(scratch + offset + count * bytes, "after the writes");
  endtask

  task check_sbaddress(bit [31:0] expected, string what);
    bit [31:0] value;
    read_ok(ASbaddress0, value, "sbaddress0");
    if (value != expected) begin
      fail($sformatf("sbaddress0 0x%08x %s, expected 0x%08x", value, what, expected));
    end
  endtask

  // Reads count items with read-on-address and read-on-data; sbdata0 then holds the last.
  task sb_check(int unsigned size_log2, int unsigned offset, int unsigned count);
    bit [31:0] value;
    bit [31:0] expected;
    int unsigned bytes;
    bytes = 1 << size_log2;
    write_ok(ASbcs, sbcs_value(size_log2, 1'b1, 1'b1, 1'b1), "sbcs");
    write_ok(ASbaddress0, scratch + offset, "sbaddress0 (read)");
    for (int unsigned i = 0; i < count; i++) begin
      // The read of the last item would start one more access past the range: read it with
      // read-on-data off.
      if (i == count - 1) write_ok(ASbcs, sbcs_value(size_log2, 1'b0, 1'b1, 1'b0), "sbcs");
      read_ok(ASbdata0, value, "sbdata0");
      expected = 0;
      for (int unsigned b = 0; b < bytes; b++) expected[8*b+:8] = scratch_model[offset+i*bytes+b];
      if (value != expected) begin
        fail($sformatf(
             "system-bus read of %0d bytes at 0x%08x: 0x%08x, written 0x%08x",
             bytes,
             scratch + offset + i * bytes,
             value,
             expected
             ));
      end
    end
    check_sbaddress(scratch + offset + count * bytes, "after the reads");
  endtask

  task case_sysbus();
    bit [31:0] dpc;
    bit [31:0] value;
    bit [31:0] expected;
    bit        slverr;
    wait_cycles_or_end(300);
    halt();
    check_halt(3'd3, dpc);
    read_ok(ASbcs, value, "sbcs");
    if (value != 32'h2004_0407) fail($sformatf("sbcs 0x%08x at reset", value));
    for (int unsigned round = 0; round < 2; round++) begin
      sb_fill(2, 0, 16);
      sb_fill(1, 64, 32);
      sb_fill(0, 128, 64);
      sb_fill(0, 192, 4);
      sb_fill(1, 196, 5);
      sb_check(2, 0, 50);
      sb_check(1, 0, 100);
      sb_check(0, 0, 200);
    end
    // ITCM halfwords of the program image
    write_ok(ASbcs, sbcs_value(1, 1'b1, 1'b1, 1'b1), "sbcs");
    write_ok(ASbaddress0, cfg.boot_addr, "sbaddress0");
    for (int unsigned i = 0; i < 8; i++) begin
      if (i == 7) write_ok(ASbcs, sbcs_value(1, 1'b0, 1'b1, 1'b0), "sbcs");
      read_ok(ASbdata0, value, "sbdata0");
      expected = ib_model_image_read(cfg.boot_addr + 4 * (i / 2));
      expected = (i % 2 == 1) ? (expected >> 16) : (expected & 32'h0000_FFFF);
      if (value != expected) begin
        fail($sformatf("ITCM halfword %0d read 0x%08x, image 0x%08x", i, value, expected));
      end
    end
    // Errors: sbaccess 3 and 4, misaligned halfword, access refused while sberror is set
    for (int unsigned size = 3; size <= 4; size++) begin
      write_ok(ASbcs, sbcs_value(size, 1'b1, 1'b0, 1'b0), "sbcs");
      apb_write(ASbaddress0, scratch, slverr);
      if (!slverr) fail($sformatf("system-bus read with sbaccess %0d without PSLVERR", size));
      check_sberror(3'd4, $sformatf("sbaccess %0d", size));
    end
    write_ok(ASbcs, sbcs_value(1, 1'b0, 1'b0, 1'b0), "sbcs");
    write_ok(ASbaddress0, scratch + 1, "sbaddress0");
    apb_write(ASbdata0, 32'hFFFF, slverr);
    if (!slverr) fail("misaligned system-bus halfword write without PSLVERR");
    read_ok(ASbcs, value, "sbcs");
    if (value[14:12] != 3'd3) fail($sformatf("sberror %0d after a misaligned write", value[14:12]));
    write_ok(ASbaddress0, scratch, "sbaddress0");
    apb_write(ASbdata0, 32'hFFFF, slverr);
    if (!slverr) fail("system-bus write while sberror is set without PSLVERR");
    write_ok(ASbcs, 32'h0000_7000, "sbcs error clear");
    sb_check(2, 0, 2);
    resume(dpc);
  endtask

  // Polls sbcs (value: its last read) until the peripheral read has ended without sberror.
  task sb_read_end(inout bit [31:0] value);
    for (int unsigned n = 0; n < PollLimit && value[21]; n++) read_ok(ASbcs, value, "sbcs");
    if (value[21]) fail("sbbusy still 1 after the peripheral read");
    if (value[14:12] != 0) fail($sformatf("sberror %0d after a peripheral read", value[14:12]));
  endtask

  // A system-bus read of the peripheral port with up to SlowPeriphWait wait states outlasts the
  // transfer's WaitLimit: sbbusy is then 1 after PREADY, and an access started while it is 1
  // sets sbbusyerror with PSLVERR. While sbbusyerror is set no access starts; W1C clears it.
  task case_sbbusy();
    bit [31:0] dpc;
    bit [31:0] value;
    bit        slverr;
    bit        busy_seen;
    wait_cycles_or_end(300);
    halt();
    check_halt(3'd3, dpc);
    cfg.periph_wait_max = SlowPeriphWait;
    busy_seen = 1'b0;
    // A second read right after the first: refused with sbbusyerror if the first is still in
    // flight, else it simply runs (the wait states are random, so either may happen).
    for (int unsigned i = 0; i < 20 && !busy_seen && !failed; i++) begin
      write_ok(ASbcs, sbcs_value(2, 1'b1, 1'b0, 1'b0), "sbcs");
      write_ok(ASbaddress0, SlowPeriphAddr, "sbaddress0 (peripheral read)");
      apb_write(ASbaddress0, SlowPeriphAddr, slverr);
      read_ok(ASbcs, value, "sbcs");
      if (slverr) begin
        busy_seen = 1'b1;
        if (!value[22]) fail($sformatf("sbcs 0x%08x: PSLVERR without sbbusyerror", value));
      end else if (value[22]) begin
        fail($sformatf("sbcs 0x%08x: sbbusyerror without PSLVERR", value));
      end
      sb_read_end(value);
    end
    cfg.periph_wait_max = 0;
    if (!busy_seen) fail("premise: no read was refused for sbbusy in 20 tries");
    // sbbusyerror set: no access starts
    write_ok(ASbcs, sbcs_value(2, 1'b1, 1'b0, 1'b0), "sbcs");
    apb_write(ASbaddress0, scratch, slverr);
    if (busy_seen && !slverr) fail("a system-bus read while sbbusyerror is 1 without PSLVERR");
    write_ok(ASbcs, 32'h0040_0000, "sbbusyerror clear");
    read_ok(ASbcs, value, "sbcs");
    if (value[22] || value[21]) fail($sformatf("sbcs 0x%08x after the sbbusyerror clear", value));
    sb_fill(2, 0, 2);
    sb_check(2, 0, 2);
    command_while_busy();
    resume(dpc);
  endtask

  // An abstract command written while a system-bus read of the slow peripheral is in flight
  // (sbbusy 1): the module has one operation at a time, so the command is refused with cmderr
  // 1 (busy) and PSLVERR. A read that ended before the write lets the command run (cmderr 0).
  task command_while_busy();
    bit [31:0] value;
    bit        slverr;
    bit [2:0]  cmderr;
    bit        refused;
    refused = 1'b0;
    cfg.periph_wait_max = SlowPeriphWait;
    for (int unsigned i = 0; i < 20 && !refused && !failed; i++) begin
      write_ok(ASbcs, sbcs_value(2, 1'b1, 1'b0, 1'b0), "sbcs");
      apb_write(ASbaddress0, SlowPeriphAddr, slverr);
      if (slverr) fail("a system-bus read of the slow peripheral got PSLVERR");
      read_ok(ASbcs, value, "sbcs");
      if (value[21]) begin
        command(CmdRead | 32'(RegGpr0 + 16'd2), CmdGprRead, slverr, cmderr);
        if (cmderr == 3'd1) refused = 1'b1;
        else if (cmderr != 3'd0) fail($sformatf("a command during sbbusy gave cmderr %0d", cmderr));
      end
      sb_read_end(value);
    end
    cfg.periph_wait_max = 0;
    if (!refused) fail("premise: no command met a system-bus access in flight in 20 tries");
    // The command after the access: it runs
    expect_cmderr(CmdRead | 32'(RegGpr0 + 16'd2), CmdGprRead, 3'd0, "a command after sbbusy");
  endtask

  // ---------------------------------------------------------------------------------------------
  // steps
  // ---------------------------------------------------------------------------------------------
  // One step from dpc; returns the new dpc. The checker requires the one record to be at dpc.
  task step(bit [31:0] dpc, bit stepie, output bit [31:0] next_dpc);
    longint unsigned records;
    bit [31:0] dcsr;
    records = env.scoreboard.records;
    rd(RegDcsr, dcsr);
    dcsr = (dcsr | DcsrStep) & ~DcsrStepie;
    if (stepie) dcsr |= DcsrStepie;
    wr(RegDcsr, dcsr);
    resume(dpc);
    wait_status(9, "allhalted after a step");
    check_halt(3'd4, next_dpc);
    $display("ib_tb: step (stepie %0d) from 0x%08x to 0x%08x: %0d records, %0d interrupts", stepie,
             dpc, next_dpc, env.scoreboard.records - records, env.scoreboard.irqs);
    checker_first();
    if (env.scoreboard.records != records + 1) begin
      fail($sformatf("a step from 0x%08x gave %0d records", dpc, env.scoreboard.records - records));
    end
  endtask

  task clear_step();
    bit [31:0] dcsr;
    rd(RegDcsr, dcsr);
    wr(RegDcsr, dcsr & ~(DcsrStep | DcsrStepie));
  endtask

  // Halt at pc by an execute trigger (action 1) on trigger 0, which is then switched off.
  task run_to(bit [31:0] pc, output bit [31:0] dpc);
    wr(RegTselect, 32'd0);
    wr(RegTdata2, pc);
    wr(RegTdata1, T1Dmode | T1ActionDbg | T1M | T1Execute);
    resume_current();
    wait_trigger_halt();
    check_halt(3'd2, dpc);
    wr(RegTdata1, 32'd0);
    if (dpc != pc) fail($sformatf("execute trigger at 0x%08x halted at 0x%08x", pc, dpc));
  endtask

  task resume_current();
    bit [31:0] dpc;
    rd(RegDpc, dpc);
    resume(dpc);
  endtask

  task wait_trigger_halt();
    bit [31:0] status;
    longint unsigned limit;
    limit = env.cycle() + TriggerLimit;
    do begin
      read_ok(ADmstatus, status, "dmstatus");
    end while (!status[9] && env.cycle() < limit && !env.scoreboard.done && !env.scoreboard.failed);
    checker_first();
    if (!status[9]) fail("no trigger halt");
  endtask

  task case_steps();
    bit [31:0] dpc;
    bit [31:0] mtvec;
    bit [31:0] wfi_pc;
    longint unsigned irqs;
    longint unsigned traps;
    bit [31:0] value;
    wait_cycles_or_end(500);
    halt();
    check_halt(3'd3, dpc);
    for (int unsigned i = 0; i < 24 && !failed; i++) step(dpc, i % 2 == 1, dpc);
    clear_step();
    // The step of an ecall: the trap is taken and the core halts at the handler
    rd(RegMtvec, mtvec);
    run_to(symbol("ib_dbg_ecall"), dpc);
    traps = env.scoreboard.traps;
    step(dpc, 1'b0, dpc);
    if (env.scoreboard.traps != traps + 1) fail("the stepped ecall did not trap");
    if (dpc != {mtvec[31:2], 2'b00}) begin
      fail($sformatf("step of ecall: dpc 0x%08x, mtvec 0x%08x", dpc, mtvec));
    end
    for (int unsigned i = 0; i < 4 && !failed; i++) step(dpc, 1'b0, dpc);
    clear_step();
    // The wfi with the timer armed: halted long enough for the timer to pend
    wfi_pc = symbol("ib_dbg_wfi");
    run_to(wfi_pc, dpc);
    repeat (2000) @(env.ctrl.cb);
    irqs = env.scoreboard.irqs;
    step(dpc, 1'b0, dpc);
    if (dpc != wfi_pc + 4) begin
      fail($sformatf("step of wfi: dpc 0x%08x, expected 0x%08x", dpc, wfi_pc + 4));
    end
    // csrsi mstatus.MIE and a nop: the interrupt is pending and enabled, but stepie is 0.
    // mstatus is read before and after each step: a step changes it only by its instruction.
    for (int unsigned i = 0; i < 2 && !failed; i++) begin
      bit [31:0] prior;
      rd(RegMstatus, prior);
      step(dpc, 1'b0, dpc);
      rd(RegMstatus, value);
      $display("ib_tb: mstatus 0x%08x before the step, 0x%08x after", prior, value);
      if (value != (prior | ((i == 0) ? (32'd1 << MstatusMie) : 32'd0))) begin
        fail($sformatf(
             "mstatus 0x%08x after the step of %s, 0x%08x before",
             value,
             (i == 0) ? "csrsi mstatus, MIE" : "a nop",
             prior
             ));
      end
    end
    if (env.scoreboard.irqs != irqs) fail("an interrupt was taken while stepping with stepie 0");
    rd(RegMip, value);
    if (!value[IrqMTimer])
      fail($sformatf("premise: mip 0x%08x without MTIP before the step", value));
    // If the stepped csrsi did not set MIE (a failure above), MIE is set by an abstract write,
    // so that the step with stepie 1 below is still judged.
    rd(RegMstatus, value);
    if (!value[MstatusMie]) wr(RegMstatus, value | (32'd1 << MstatusMie));
    step(dpc, 1'b1, dpc);
    if (env.scoreboard.irqs != irqs + 1) begin
      fail("no interrupt taken by the step with stepie 1 and the timer interrupt pending");
    end else if (dpc != {mtvec[31:2], 2'b00}) begin
      fail($sformatf("step into the interrupt: dpc 0x%08x, mtvec 0x%08x", dpc, mtvec));
    end
    clear_step();
    resume(dpc);
  endtask

  // ---------------------------------------------------------------------------------------------
  // triggers
  // ---------------------------------------------------------------------------------------------
  function bit match_value(bit [31:0] value, int unsigned match, bit [31:0] tdata2);
    bit [31:0] mask;
    case (match)
      0: return value == tdata2;
      1: begin
        int unsigned ones;
        ones = 0;
        while (ones < 31 && tdata2[ones]) ones++;
        mask = ~((32'd2 << ones) - 32'd1);
        return (value & mask) == (tdata2 & mask);
      end
      2: return value >= tdata2;
      default: return value < tdata2;
    endcase
  endfunction

  // Store data of a record, right-aligned by its size (from the byte enables)
  function bit [31:0] store_value(ib_if_pkg::ib_retire_t r);
    bit [31:0] v;
    v = r.mem_wdata >> (8 * r.mem_addr[1:0]);
    case (r.mem_be >> r.mem_addr[1:0])
      4'b0001: return {24'd0, v[7:0]};
      4'b0011: return {16'd0, v[15:0]};
      default: return v;
    endcase
  endfunction

  // Whether the record satisfies the trigger's condition
  function bit record_matches(ib_if_pkg::ib_retire_t r, trig_e kind, int unsigned match,
                              bit [31:0] tdata2);
    if (r.irq || r.trap) return 1'b0;
    case (kind)
      TrigExecute: return match_value(r.pc, match, tdata2);
      // An AMO reads and writes: a load-address trigger may take it either way
      TrigLoad: begin
        return r.mem_valid && (!r.mem_we || kind_of(r.raw) == KindAmo) &&
            match_value(r.mem_addr, match, tdata2);
      end
      TrigStore: return r.mem_valid && r.mem_we && match_value(r.mem_addr, match, tdata2);
      default: return r.mem_valid && r.mem_we && match_value(store_value(r), match, tdata2);
    endcase
  endfunction

  // One trigger on trigger 'index' (chained from trigger index-1 when chain_tdata2 is given a
  // chain_kind match): resume, halt on it, step the instruction with the triggers off, check.
  task trigger_case(trig_e kind, int unsigned match, bit [31:0] tdata2, bit chained,
                    int unsigned chain_match, bit [31:0] chain_tdata2);
    bit [31:0] t1;
    bit [31:0] dpc;
    bit [31:0] value;
    ib_if_pkg::ib_retire_t r;
    int unsigned index;
    if (failed || env.scoreboard.done) return;
    index = chained ? 1 : 0;
    t1 = T1Dmode | T1ActionDbg | T1M | (32'(match) << 7);
    case (kind)
      TrigExecute: t1 |= T1Execute;
      TrigLoad: t1 |= T1Load;
      TrigStore: t1 |= T1Store;
      default: t1 |= T1Store | T1Select;
    endcase
    if (chained) begin
      wr(RegTselect, 32'd0);
      wr(RegTdata2, chain_tdata2);
      wr(RegTdata1, T1Dmode | T1ActionDbg | T1M | T1Chain | (32'(chain_match) << 7) | (t1 & 32'h7));
    end
    wr(RegTselect, 32'(index));
    wr(RegTdata2, tdata2);
    wr(RegTdata1, t1);
    rd(RegTdata1, value);
    if (value != (32'h6000_0000 | t1)) fail($sformatf("tdata1 0x%08x, written 0x%08x", value, t1));
    env.scoreboard.rec_log.delete();
    env.scoreboard.rec_log_on = 1'b1;
    resume_current();
    wait_trigger_halt();
    env.scoreboard.rec_log_on = 1'b0;
    if (failed || env.scoreboard.done) return;
    check_halt(3'd2, dpc);
    rd(RegTdata1, value);
    if (!value[22])
      fail($sformatf("trigger %0d (kind %0d, match %0d): hit0 not set", index, kind, match));
    foreach (env.scoreboard.rec_log[i]) begin
      if (record_matches(
          env.scoreboard.rec_log[i], kind, match, tdata2
        ) && !(kind == TrigLoad && kind_of(
          env.scoreboard.rec_log[i].raw
        ) == KindAmo) && (!chained || record_matches(
          env.scoreboard.rec_log[i], kind, chain_match, chain_tdata2
        ))) begin
        fail($sformatf(
             "trigger kind %0d match %0d value 0x%08x: pc 0x%08x retired matching",
             kind,
             match,
             tdata2,
             env.scoreboard.rec_log[i].pc
             ));
      end
    end
    for (int unsigned t = 0; t < Triggers; t++) begin
      wr(RegTselect, 32'(t));
      wr(RegTdata1, 32'd0);
    end
    env.scoreboard.rec_log.delete();
    env.scoreboard.rec_log_on = 1'b1;
    step(dpc, 1'b0, value);
    clear_step();
    env.scoreboard.rec_log_on = 1'b0;
    if (env.scoreboard.rec_log.size() != 1) return;
    r = env.scoreboard.rec_log[0];
    if (!record_matches(
        r, kind, match, tdata2
      ) || (chained && !record_matches(
        r, kind, chain_match, chain_tdata2
      ))) begin
      fail($sformatf(
           "trigger kind %0d match %0d value 0x%08x fired at pc 0x%08x (mem %0d we %0d %s",
           kind,
           match,
           tdata2,
           r.pc,
           r.mem_valid,
           r.mem_we,
           $sformatf(
             "addr 0x%08x data 0x%08x), which does not match", r.mem_addr, store_value(r)
           )
           ));
    end
    triggers_fired++;
    cv_trig = kind;
    cv_match = match;
    cg_trigger.sample();
  endtask

  task case_triggers();
    bit [31:0] dpc;
    bit [31:0] buf_addr;
    bit [31:0] div_pc;
    bit [31:0] loop_pc;
    bit [31:0] value;
    longint unsigned records;
    buf_addr = symbol("ib_dbg_buf");
    div_pc = symbol("ib_dbg_div");
    loop_pc = symbol("ib_dbg_loop");
    wait_cycles_or_end(300);
    halt();
    check_halt(3'd3, dpc);
    // Execute
    trigger_case(TrigExecute, 0, div_pc, 1'b0, 0, 0);
    trigger_case(TrigExecute, 2, symbol("ib_dbg_ecall"), 1'b0, 0, 0);
    trigger_case(TrigExecute, 3, loop_pc, 1'b0, 0, 0);
    trigger_case(TrigExecute, 1, {div_pc[31:4], 4'b0111}, 1'b0, 0, 0);
    // Load address
    trigger_case(TrigLoad, 0, buf_addr + 4, 1'b0, 0, 0);
    trigger_case(TrigLoad, 2, buf_addr + 5, 1'b0, 0, 0);
    trigger_case(TrigLoad, 3, buf_addr + 4, 1'b0, 0, 0);
    trigger_case(TrigLoad, 1, buf_addr + 32'h0000_0007, 1'b0, 0, 0);
    // Store address
    trigger_case(TrigStore, 0, buf_addr + 6, 1'b0, 0, 0);
    trigger_case(TrigStore, 2, buf_addr + 5, 1'b0, 0, 0);
    trigger_case(TrigStore, 3, buf_addr + 4, 1'b0, 0, 0);
    trigger_case(TrigStore, 1, buf_addr + 32'h0000_0005, 1'b0, 0, 0);
    // Chain: store address >= buf + 4 and < buf + 8 (the halfword store)
    trigger_case(TrigStore, 3, buf_addr + 8, 1'b1, 2, buf_addr + 4);
    // Store data
    trigger_case(TrigData, 0, DataMark, 1'b0, 0, 0);
    trigger_case(TrigData, 2, DataMark, 1'b0, 0, 0);
    trigger_case(TrigData, 1, DataMark | 32'h0000_003F, 1'b0, 0, 0);
    trigger_case(TrigData, 3, 32'h0000_0100, 1'b0, 0, 0);
    // u only: must not fire in M-mode
    if (failed || env.scoreboard.done) return;
    wr(RegTselect, 32'd0);
    wr(RegTdata2, 32'd0);
    wr(RegTdata1, T1Dmode | T1ActionDbg | T1U | (32'd2 << 7) | T1Execute);
    records = env.scoreboard.records;
    resume_current();
    repeat (3000) @(env.ctrl.cb);
    read_ok(ADmstatus, value, "dmstatus");
    if (value[9]) fail("a trigger with only u set fired in M-mode");
    if (env.scoreboard.records == records) fail("nothing retired with the u-only trigger set");
    halt();
    check_halt(3'd3, dpc);
    wr(RegTdata1, 32'd0);
    resume(dpc);
  endtask

  // An execute trigger on the AMO: it must halt before the AMO has any effect.
  task case_trigger_amo();
    bit [31:0] dpc;
    wait_cycles_or_end(300);
    halt();
    check_halt(3'd3, dpc);
    trigger_case(TrigExecute, 0, symbol("ib_dbg_amo"), 1'b0, 0, 0);
    resume_current();
  endtask

  // dcsr.stoptime after the program's end (the program reads the machine timer, which the
  // model counts; nothing reads it after the end): halted with stoptime 0 the time CSR counts,
  // with stoptime 1 it holds, and it counts again after the resume.
  task case_stoptime();
    bit [31:0] dpc;
    bit [31:0] dcsr;
    bit [31:0] t0;
    bit [31:0] t1;
    wait_end();
    if (failed || env.scoreboard.failed) return;
    halt();
    check_halt(3'd3, dpc);
    rd(RegDcsr, dcsr);
    wr(RegDcsr, dcsr & ~DcsrStoptime);
    rd(RegTime, t0);
    repeat (200) @(env.ctrl.cb);
    rd(RegTime, t1);
    if (t1 == t0) fail($sformatf("time 0x%08x did not count while halted with stoptime 0", t0));
    wr(RegDcsr, dcsr | DcsrStoptime);
    rd(RegTime, t0);
    repeat (200) @(env.ctrl.cb);
    rd(RegTime, t1);
    if (t1 != t0) fail($sformatf("time went from 0x%08x to 0x%08x with stoptime 1", t0, t1));
    resume(dpc);
    repeat (200) @(env.ctrl.cb);
    halt();
    check_halt(3'd3, dpc);
    rd(RegTime, t1);
    if (t1 == t0) fail("time did not count again after the resume");
    rd(RegDcsr, dcsr);
    wr(RegDcsr, dcsr & ~DcsrStoptime);
    resume(dpc);
  endtask

  // Clears ib_dbg_amo_on over the system bus: the program runs no AMO from then on.
  task amo_off();
    bit [31:0] dpc;
    halt();
    check_halt(3'd3, dpc);
    sb_write(symbol("ib_dbg_amo_on"), 2, 32'd0);
    resume(dpc);
  endtask

  // ---------------------------------------------------------------------------------------------
  // resets
  // ---------------------------------------------------------------------------------------------
  task case_reset_dbg();
    bit [31:0] dpc;
    bit [31:0] value;
    bit        halted;
    longint unsigned records;
    wait_cycles_or_end(400);
    halt();
    check_halt(3'd3, dpc);
    // The debug domain alone, during a system-bus write: the core stays halted. The write's
    // transfer is cut by the reset (the outer fork keeps disable fork to this transfer).
    write_ok(ASbcs, sbcs_value(2, 1'b0, 1'b0, 1'b0), "sbcs");
    write_ok(ASbaddress0, scratch, "sbaddress0");
    fork
      begin
        fork
          begin
            bit [31:0]   rdata;
            bit          s;
            bit          t;
            int unsigned w;
            env.apb.transfer(1'b1, ASbdata0, 32'hDEB0_0001, 4'hF, rdata, s, t, w);
          end
        join_none
        repeat ($urandom_range(8, 3)) @(env.apb.vif.cb);
        env.ctrl.dbg_rst_n = 1'b0;
        repeat (5) @(env.ctrl.cb);
        disable fork;
      end
    join
    env.apb.vif.cb.psel <= 1'b0;
    env.apb.vif.cb.penable <= 1'b0;
    repeat (3) @(env.apb.vif.cb);
    records = env.scoreboard.records;
    #($urandom_range(9000, 1));
    env.ctrl.dbg_rst_n = 1'b1;
    repeat (4) @(env.apb.vif.cb);
    write_ok(ADmcontrol, DmActive, "dmactive after the debug reset");
    repeat (100) @(env.ctrl.cb);
    if (env.scoreboard.records != records) begin
      fail($sformatf(
           "the core left debug mode at the debug-domain reset (%0d records since)",
           env.scoreboard.records - records
           ));
    end
    read_ok(ADmstatus, value, "dmstatus");
    halted = value[9];
    if (!halted) fail($sformatf("dmstatus 0x%08x: not halted after a debug-domain reset", value));
    read_ok(AData0, value, "data0");
    if (value != 0) fail($sformatf("data0 0x%08x after the debug reset", value));
    if (!halted) return;
    check_gprs();
    resume(dpc);
  endtask

  // A core reset during an abstract command: busy clears, cmderr 0 or 4; then halt-on-reset
  // after rst_ni alone.
  task case_reset_core();
    bit [31:0] dpc;
    bit [31:0] value;
    bit        ok;
    wait_cycles_or_end(400);
    halt();
    check_halt(3'd3, dpc);
    write_ok(ADmcontrol, DmActive | DmSetresethaltreq, "setresethaltreq");
    fork
      begin
        bit s;
        apb_write(ACommand, CmdRead | 32'(RegGpr0 + 16'd2), s);
      end
    join_none
    repeat ($urandom_range(6, 2)) @(env.apb.vif.cb);
    env.ctrl.rst_n = 1'b0;
    env.ctrl.fetch_enable = 1'b0;
    env.host.dma_on = 1'b0;
    repeat (40) @(env.apb.vif.cb);
    read_ok(AAbstractcs, value, "abstractcs after the core reset");
    if (value[12]) fail("abstractcs.busy still 1 with the core in reset");
    if (value[10:8] != 3'd0 && value[10:8] != 3'd4) begin
      fail($sformatf("cmderr %0d after a core reset during the command", value[10:8]));
    end
    write_ok(AAbstractcs, 32'h0000_0700, "cmderr clear");
    read_ok(ADmstatus, value, "dmstatus in core reset");
    if (!value[12] || !value[13]) fail($sformatf("dmstatus 0x%08x: core not unavailable", value));
    // Release the core domain alone and run the program again from its image
    #($urandom_range(2000, 1));
    env.ctrl.rst_n = 1'b1;
    repeat (4) @(env.ctrl.cb);
    env.scoreboard.restart();
    env.load_program(ok);
    if (!ok) begin
      fail($sformatf("program reload: %s", env.load_error));
      return;
    end
    // The TCMs kept their contents through the core reset: the DMA window, outside the image,
    // still holds the host's data, which the reloaded model takes once the host is idle.
    env.host.wait_idle_for(64'(DrainLimit), ok);
    if (!ok) fail("host bursts without a response after the core reset");
    for (bit [31:0] a = cfg.dma_base; a < cfg.dma_base + cfg.dma_bytes; a += 4) begin
      env.mem_cmp.tcm_word(a, value, ok);
      if (!ok) fail($sformatf("DTCM word 0x%08x is no codeword after the core reset", a));
      ib_model_mem_write(a, value, 32'hF);
    end
    env.host.dma_on = 1'b1;
    env.start_core();
    wait_status(9, "allhalted after the core reset with halt-on-reset");
    read_ok(ADmstatus, value, "dmstatus");
    if (!value[19] || !value[18]) fail($sformatf("dmstatus 0x%08x without allhavereset", value));
    check_halt(3'd5, dpc);
    if (dpc != cfg.boot_addr) begin
      fail($sformatf("halt-on-reset: dpc 0x%08x, boot address 0x%08x", dpc, cfg.boot_addr));
    end
    if (env.scoreboard.records != 0) fail("instructions retired before the halt-on-reset");
    write_ok(ADmcontrol, DmActive | DmAckhavereset | DmClrresethaltreq, "ackhavereset");
    read_ok(ADmstatus, value, "dmstatus");
    if (value[19] || value[18]) fail("allhavereset still 1 after ackhavereset");
    resume(dpc);
  endtask

  task drain();
    longint unsigned limit;
    limit = env.cycle() + 64'(DrainLimit);
    while (!env.host.idle() && env.cycle() < limit) @(env.ctrl.cb);
    if (!env.host.idle()) fail("DMA bursts still outstanding 20000 cycles after the last one");
  endtask

  // ---------------------------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------------------------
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
        "halts": case_halts();
        "regs": case_regs();
        "sysbus": case_sysbus();
        "sbbusy": case_sbbusy();
        "steps": case_steps();
        "triggers": case_triggers();
        "trigger_amo": case_trigger_amo();
        "reset_dbg": case_reset_dbg();
        "reset_core": case_reset_core();
        "stoptime": case_stoptime();
        default: fail($sformatf("unknown +dbg_case=%s", dbg_case));
      endcase
      wait_end();
      env.host.dma_on = 1'b0;
      drain();
      if (dbg_case == "reset_core") env.mem_cmp.compare_tcm = 1'b0;
      memory_check();
    end
    check_end();
    $display("ib_tb: debug %s: %0d halts (%0d in wfi), %0d triggers fired", dbg_case, halts_done,
             wfi_halts, triggers_fired);
    $display("ib_tb: instruction at dpc: alu %0d branch %0d load %0d store %0d amo %0d %s",
             kind_count[KindAlu], kind_count[KindBranch], kind_count[KindLoad],
             kind_count[KindStore], kind_count[KindAmo],
             $sformatf("muldiv %0d csr %0d system %0d wfi %0d", kind_count[KindMulDiv],
                       kind_count[KindCsr], kind_count[KindSystem], kind_count[KindWfi]));
    report();
  endtask
endclass
