// ib_test_fault_wb_reset: a core reset (rst_ni) that cuts a D-cache write-back on the data
// master, and the fatal event that the master's adapter logs for the lost write
// (doc/fault.rst, "AXI master adapters" rule 12; doc/integration.rst, "What a core reset
// loses"). The memory agents stay on the power-on reset, which is never asserted after the
// start. It adds to the mailbox of ib_test_fault_rec (dv/tests/cases/fault_wb_reset.c):
//   WB_CUT_ARM  ARG0 line address: the data agent's W channel stops accepting at the first beat
//               of the next write burst to the line, and the bench counts from now on the W
//               beats that the D-cache gives to the adapter (the only writer of the run)
//   WB_CUT      after the acknowledge the bench waits (at most StallWaitCycles) until that
//               burst's address is accepted at the pins and its first beat is held there,
//               SettleCycles more, then asserts rst_ni at a random point of the clock period;
//               fewer beats than the burst has must have left the D-cache by then (else
//               nothing is cut and the test fails). The reset is held HoldCycles; the W
//               channel accepts again after ReleaseCycles of them. Then the TCMs and the model
//               are reloaded and the program starts again (RUN_INDEX 1) with the start-up
//               code's trap hook pointed at the program's wb_nmi_hook, as the fatal event's
//               NMI may come before main installs its own
//   WB_INFO     ARG0 0: RESULT = the cut burst's address at the pins, 1: its AWID, 2: the W
//               beats the D-cache had given before the reset, 3: fault_fatal_o now, 4: the
//               cycles since the reset with a fatal event on the collector's input of the data
//               master's adapter (the covergroup's daxi input)
class ib_test_fault_wb_reset extends ib_test_fault_rec;
  localparam bit [7:0] OpWbCutArm = 8'd45;
  localparam bit [7:0] OpWbCut = 8'd46;
  localparam bit [7:0] OpWbInfo = 8'd47;
  localparam int unsigned StallWaitCycles = 5000;
  localparam int unsigned SettleCycles = 20;
  localparam int unsigned HoldCycles = 20;
  localparam int unsigned ReleaseCycles = 10;
  localparam int unsigned DaxiInput = 12;  // the data master adapter's event input

  bit          counting;
  int unsigned dcache_beats;    // W beats taken from the D-cache since WB_CUT_ARM
  int unsigned beats_at_reset;
  bit [31:0]   cut_addr;
  bit [3:0]    cut_id;
  bit          cut_due;
  int unsigned daxi_fatal_cycles;  // since the cut's reset

  function new(ib_env env);
    super.new(env);
    counting = 1'b0;
    dcache_beats = 0;
    beats_at_reset = 0;
    cut_addr = '0;
    cut_id = '0;
    cut_due = 1'b0;
    daxi_fatal_cycles = 0;
  endfunction

  virtual task run();
    fork
      beat_thread();
      cut_thread();
    join_none
    super.run();
  endtask

  task beat_thread();
    forever begin
      @(env.probe.cb);
      if (counting && env.probe.cb.core_rst_n && env.probe.cb.dcache_w_hs) dcache_beats++;
      if (env.probe.cb.fault_events[DaxiInput].fatal) daxi_fatal_cycles++;
    end
  endtask

  // The start-up code's trap hook (read before .bss is cleared) at the program's wb_nmi_hook.
  task set_nmi_hook();
    set_trap_hook("wb_nmi_hook");
  endtask

  // The reset that WB_CUT asked for, once the mailbox has acknowledged it.
  task cut_thread();
    forever begin
      bit ok;
      int unsigned waited;
      ib_axi_txn t;
      @(env.ctrl.cb);
      if (!cut_due) continue;
      cut_due = 1'b0;
      waited = 0;
      while (env.dmem.w_stall_txn == null && waited < StallWaitCycles) begin
        @(env.ctrl.cb);
        waited++;
      end
      t = env.dmem.w_stall_txn;
      if (t == null) fail("no write burst of the line reached the stalled W channel");
      repeat (SettleCycles) @(env.ctrl.cb);
      beats_at_reset = dcache_beats;
      counting = 1'b0;
      if (t != null) begin
        cut_addr = t.addr;
        cut_id = t.id;
        $display("[%0t] wb_reset: write burst 0x%08x ID %0d, %0d of %0d beats given %s", $time,
                 t.addr, t.id, beats_at_reset, t.beats(), "by the D-cache at the reset");
        if (beats_at_reset >= t.beats()) begin
          fail($sformatf(
               "the D-cache had given all %0d beats of the write-back: nothing cut", t.beats()));
        end
      end
      #($urandom_range(2352, 1));
      env.ctrl.rst_n = 1'b0;
      env.ctrl.fetch_enable = 1'b0;
      daxi_fatal_cycles = 0;
      repeat (ReleaseCycles) @(env.ctrl.cb);
      env.dmem.release_stalls();
      repeat (HoldCycles - ReleaseCycles) @(env.ctrl.cb);
      env.ctrl.rst_n = 1'b1;
      while (!env.probe.cb.core_rst_n) @(env.ctrl.cb);
      run_index++;
      // The mailbox words of the new run start from zero.
      env.periph.regs[MbAck] = 32'h0;
      env.periph.regs[MbCmd] = 32'h0;
      last_cmd = 32'h0;
      env.scoreboard.restart();
      zero_dtcm();
      env.load_program(ok);
      if (!ok) begin
        fail($sformatf("program load after the reset: %s", env.load_error));
        continue;
      end
      set_nmi_hook();
      env.start_core();
    end
  endtask

  virtual task operation(bit [7:0] op, bit [31:0] arg0, bit [31:0] arg1, bit [31:0] arg2,
                         output bit [31:0] result);
    result = 0;
    case (op)
      OpWbCutArm: begin
        env.dmem.inject({arg0[31:2], 2'b00}, 4, ib_axi_mem_agent::InjStallW, 1, 0,
                        ib_axi_mem_agent::DirWrite);
        dcache_beats = 0;
        counting = 1'b1;
      end
      OpWbCut: cut_due = 1'b1;
      OpWbInfo: begin
        case (arg0)
          0: result = cut_addr;
          1: result = 32'(cut_id);
          2: result = beats_at_reset;
          3: result = 32'(env.probe.cb.fault_fatal);
          default: result = daxi_fatal_cycles;
        endcase
      end
      default: super.operation(op, arg0, arg1, arg2, result);
    endcase
  endtask
endclass
