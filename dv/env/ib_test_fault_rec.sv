// ib_test_fault_rec: the fault collector's records and watchdogs across the resets and halts
// that the bench applies at the program's request (doc/fault.rst). It adds to the mailbox of
// ib_test_bus_fault (dv/tests/cases/fault_rec.h):
//   CORE_RESET  ARG0 0: rst_ni alone, 1: the debug module's ndmreset; ARG1, ARG2 kept for the
//               next run (SAVED). After the acknowledge the bench resets the core (held 20
//               cycles), reloads the TCMs and the reference model and starts the program again;
//               the power-on reset is never asserted, so the collector keeps its records
//   RUN_INDEX   RESULT = the number of core resets done by CORE_RESET
//   SAVED       ARG0 0/1: RESULT = ARG1/ARG2 of the last CORE_RESET
//   HALT        ARG0 cycles: the debug module halts the core (haltreq, allhalted), the bench
//               waits ARG0 core cycles and resumes it at dpc (resumereq, allresumeack)
//   WDT_RESET   ARG0 0: the watchdog-clock domain's reset (wdt_rst_ni) alone, 1: the core's
//               alone (rst_ni, then the program again as for CORE_RESET), held ARG1 cycles
class ib_test_fault_rec extends ib_test_bus_fault;
  localparam bit [7:0] OpCoreReset = 8'd40;
  localparam bit [7:0] OpRunIndex = 8'd41;
  localparam bit [7:0] OpSaved = 8'd42;
  localparam bit [7:0] OpHalt = 8'd43;
  localparam bit [7:0] OpWdtReset = 8'd44;
  localparam bit [11:0] ADmcontrol = 12'h040;
  localparam bit [11:0] ADmstatus = 12'h044;
  localparam bit [31:0] DmActive = 32'h0000_0001;
  localparam bit [31:0] DmNdmreset = 32'h0000_0002;
  localparam bit [31:0] DmHaltreq = 32'h8000_0000;
  localparam bit [31:0] DmResumereq = 32'h4000_0000;
  localparam int unsigned StatusPolls = 2000;
  localparam int unsigned HoldCycles = 20;

  int unsigned run_index;
  bit [31:0]   saved[2];
  bit          reset_due;
  bit [31:0]   reset_kind;

  function new(ib_env env);
    super.new(env);
    run_index = 0;
    saved = '{0, 0};
    reset_due = 1'b0;
    reset_kind = 0;
  endfunction

  virtual task run();
    fork
      reset_thread();
    join_none
    super.run();
  endtask

  task apb_write(bit [11:0] addr, bit [31:0] value);
    bit [31:0]   rdata;
    bit          slverr;
    bit          timeout;
    int unsigned waited;
    env.apb.transfer(1'b1, addr, value, 4'hF, rdata, slverr, timeout, waited);
    if (slverr || timeout) fail($sformatf("debug write 0x%03x: PSLVERR or no PREADY", addr));
  endtask

  task apb_read(bit [11:0] addr, output bit [31:0] value);
    bit          slverr;
    bit          timeout;
    int unsigned waited;
    env.apb.transfer(1'b0, addr, 32'h0, 4'hF, value, slverr, timeout, waited);
    if (slverr || timeout) fail($sformatf("debug read 0x%03x: PSLVERR or no PREADY", addr));
  endtask

  // Polls dmstatus until bit b is set; fails after StatusPolls reads.
  task wait_dmstatus(int unsigned b, string what);
    bit [31:0] value;
    for (int unsigned n = 0; n < StatusPolls; n++) begin
      apb_read(ADmstatus, value);
      if (value[b]) return;
    end
    fail($sformatf("dmstatus never showed %s", what));
  endtask

  // Writes zero over the whole DTCM through the slave port before a reload: the model holds
  // zero outside the program's segments after its load, and the words the run before the
  // reset wrote there (its stack) must not differ from it.
  task zero_dtcm();
    int unsigned beats;
    beats = 16;
    for (bit [31:0] a = 0; a < cfg.dtcm_bytes; a += beats * cfg.axi_data_bytes) begin
      ib_axi_txn t;
      t = new(cfg.axi_data_bytes);
      t.write = 1'b1;
      t.id = 4'($urandom);
      t.addr = ib_tb_cfg::DtcmBase + a;
      t.len = 8'(beats - 1);
      for (int unsigned n = 0; n < beats; n++) begin
        t.data.push_back(64'h0);
        t.strb.push_back(8'((1 << cfg.axi_data_bytes) - 1));
      end
      env.host.queue(t);
    end
    env.host.wait_idle();
  endtask

  // The reset a CORE_RESET or WDT_RESET asked for, once the mailbox has acknowledged it.
  task reset_thread();
    forever begin
      bit ok;
      @(env.ctrl.cb);
      if (!reset_due) continue;
      reset_due = 1'b0;
      repeat (50) @(env.ctrl.cb);
      if (reset_kind == 1) begin
        apb_write(ADmcontrol, DmActive);
        apb_write(ADmcontrol, DmActive | DmNdmreset);
        repeat (HoldCycles) @(env.ctrl.cb);
        apb_write(ADmcontrol, DmActive);
      end else begin
        #($urandom_range(2352, 1));
        env.ctrl.rst_n = 1'b0;
        env.ctrl.fetch_enable = 1'b0;
        repeat (HoldCycles) @(env.ctrl.cb);
        env.ctrl.rst_n = 1'b1;
      end
      env.ctrl.fetch_enable = 1'b0;
      while (!env.probe.cb.core_rst_n) @(env.ctrl.cb);
      run_index++;
      // The mailbox words of the new run start from zero.
      env.periph.regs[MbAck] = 32'h0;
      env.periph.regs[MbCmd] = 32'h0;
      last_cmd = 32'h0;
      env.scoreboard.restart();
      zero_dtcm();
      env.load_program(ok);
      if (!ok) fail($sformatf("program load after the reset: %s", env.load_error));
      else env.start_core();
    end
  endtask

  virtual task operation(bit [7:0] op, bit [31:0] arg0, bit [31:0] arg1, bit [31:0] arg2,
                         output bit [31:0] result);
    result = 0;
    case (op)
      OpCoreReset: begin
        saved[0] = arg1;
        saved[1] = arg2;
        reset_kind = arg0;
        reset_due = 1'b1;
      end
      OpRunIndex: result = run_index;
      OpSaved: result = saved[arg0[0]];
      OpHalt: begin
        apb_write(ADmcontrol, DmActive);
        apb_write(ADmcontrol, DmActive | DmHaltreq);
        wait_dmstatus(9, "allhalted");
        apb_write(ADmcontrol, DmActive);
        repeat (arg0) @(env.ctrl.cb);
        env.scoreboard.expect_pc = env.probe.cb.dbg_dpc;
        env.scoreboard.expect_pc_valid = 1'b1;
        apb_write(ADmcontrol, DmActive | DmResumereq);
        wait_dmstatus(17, "allresumeack");
        apb_write(ADmcontrol, DmActive);
      end
      OpWdtReset: begin
        if (arg0 == 0) begin
          #($urandom_range(19999, 1));
          env.ctrl.wdt_rst_n = 1'b0;
          repeat (arg1) @(env.ctrl.cb);
          #($urandom_range(19999, 1));
          env.ctrl.wdt_rst_n = 1'b1;
        end else begin
          reset_kind = 0;
          reset_due = 1'b1;
        end
      end
      default: super.operation(op, arg0, arg1, arg2, result);
    endcase
  endtask
endclass
