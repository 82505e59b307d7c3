// ib_test_bus_fault: lost responses, ports that stop accepting and write ordering on both AXI
// masters (doc/fault.rst, AXI master adapters; doc/dcache.rst), at the top level, the memory
// agents on the power-on reset. It adds to the mailbox of ib_test_fault
// (dv/tests/cases/bus_mailbox.h):
//   DROP_KIND  ARG0 master (0 instruction, 1 data), ARG1 transaction kind (ib_axi_mem_agent
//              Kind*), ARG2 count: the next ARG2 bursts of that kind on that master never get
//              a response (until RELEASE)
//   STALL      ARG0 address, ARG1 channel (0 data AR, 1 data AW, 2 data W, 3 instruction AR):
//              the channel stops accepting at the next request (W: the first data beat of the
//              next write) whose address is the word's; it stays stalled until RELEASE
//   RELEASE    every stalled channel of both masters accepts again, every dropped
//              response is given after its latency (a late response), and the DROP_KIND
//              counts not used up (requests the master refused never reached the pins) end
//   DROPPED    ARG0 master: RESULT = the number of bursts whose response was dropped; with
//              ARG1 = n + 1 the address of the n-th of them instead
//   STALLED    ARG0 master: RESULT = the number of channel stalls begun
//   WB_ARM     ARG0 line address: counts the write bursts of the data master to that line from
//              now on
//   WB_COUNT   RESULT = that count (the agent's own record of its accepted AW handshakes)
//   OPEN       RESULT = the bursts both memory agents accepted and have not answered in full
// With +order_check the order monitor (ib_order_monitor) checks posted uncached and device
// stores against peripheral accesses and fences at the pins; an overtaking fails the test.
// lost_response_hangs (make bench) is 1 if the program did not end, else 0.
class ib_test_bus_fault extends ib_test_fault;
  localparam bit [7:0] OpDropKind = 8'd30;
  localparam bit [7:0] OpStall = 8'd31;
  localparam bit [7:0] OpRelease = 8'd32;
  localparam bit [7:0] OpDropped = 8'd33;
  localparam bit [7:0] OpStalled = 8'd34;
  localparam bit [7:0] OpWbArm = 8'd35;
  localparam bit [7:0] OpWbCount = 8'd36;
  localparam bit [7:0] OpOpen = 8'd37;
  localparam bit [31:0] LineBytes = 32;

  ib_order_monitor om;
  bit              order_check;
  bit [31:0]       wb_line;
  int unsigned     wb_first;

  function new(ib_env env);
    super.new(env);
    om = new(env.probe, env.dmem.vif, env.periph.vif);
    order_check = $test$plusargs("order_check");
    // The order program (bus_order) uses no mailbox: the order monitor judges it at the pins,
    // and end_checks fails it when no posted store was checked there.
    ops_required = !order_check;
    wb_line = '0;
    wb_first = 0;
  endfunction

  virtual task run();
    fork
      order_thread();
    join_none
    super.run();
    report_hangs();
  endtask

  task order_thread();
    forever begin
      @(env.probe.cb);
      if (order_check) om.sample();
      if (order_check && om.violations != 0) fail({"order: ", om.first_error});
    end
  endtask

  function ib_axi_mem_agent agent_of(bit [31:0] master);
    return master == 0 ? env.imem : env.dmem;
  endfunction

  function int unsigned wb_count();
    int unsigned n;
    n = 0;
    for (int unsigned i = wb_first; i < env.dmem.accepted_writes.size(); i++) begin
      if ((env.dmem.accepted_writes[i].addr & ~(LineBytes - 1)) == wb_line) n++;
    end
    return n;
  endfunction

  function int unsigned open_bursts(ib_axi_mem_agent a);
    return a.rd_pending.size() + (a.r_cur != null) + a.wr_addr_q.size() + a.wr_pending.size() +
        (a.b_cur != null);
  endfunction

  virtual task operation(bit [7:0] op, bit [31:0] arg0, bit [31:0] arg1, bit [31:0] arg2,
                         output bit [31:0] result);
    ib_axi_mem_agent a;
    result = 0;
    case (op)
      OpDropKind: begin
        a = agent_of(arg0);
        a.inject_kind(arg1, ib_axi_mem_agent::InjNoResponse, arg2);
        $display("[%0t] bus: %s master: the next %0d %s bursts get no response", $time,
                 arg0 == 0 ? "instruction" : "data", arg2, ib_axi_mem_agent::kind_name(arg1));
      end
      OpStall: begin
        a = arg1 == 3 ? env.imem : env.dmem;
        a.inject({arg0[31:2], 2'b00}, 4,
                 arg1 == 2 ? ib_axi_mem_agent::InjStallW : ib_axi_mem_agent::InjStallAddr, 1, 0,
                 (arg1 == 0 || arg1 == 3) ? ib_axi_mem_agent::DirRead : ib_axi_mem_agent::DirWrite);
      end
      OpRelease: begin
        for (int k = 0; k < ib_axi_mem_agent::Kinds; k++) begin
          env.imem.inject_kind(k, ib_axi_mem_agent::InjSlvErr, 0);
          env.dmem.inject_kind(k, ib_axi_mem_agent::InjSlvErr, 0);
        end
        env.imem.release_stalls();
        env.dmem.release_stalls();
        env.imem.release_dropped();
        env.dmem.release_dropped();
      end
      OpDropped: begin
        a = agent_of(arg0);
        if (arg1 == 0) result = a.dropped.size();
        else if (arg1 <= a.dropped.size()) result = a.dropped[arg1-1].addr;
      end
      OpStalled: result = agent_of(arg0).stalls;
      OpWbArm: begin
        wb_line = arg0 & ~(LineBytes - 1);
        env.dmem.record_writes = 1'b1;
        wb_first = env.dmem.accepted_writes.size();
      end
      OpWbCount: result = wb_count();
      OpOpen: result = open_bursts(env.imem) + open_bursts(env.dmem);
      default: super.operation(op, arg0, arg1, arg2, result);
    endcase
  endtask

  virtual task end_checks();
    super.end_checks();
    if (order_check) begin
      $display("ib_tb: order: %0d posted stores, %0d peripheral request cycles, %0d fences %s",
               om.posted_stores, om.pp_checked, om.fences_checked, "checked at the pins");
      if (om.posted_stores == 0) fail("order: no posted store to check");
    end
  endtask

  function void report_hangs();
    ib_bench_stats::metric_line("lost_response_hangs", env.scoreboard.done ? "0" : "1", "0",
                                env.scoreboard.done);
  endfunction
endclass
