// ib_test_trace_nmi: ib_test_trace with the NMI pin driven at an exception, for a trace of two
// traps with nothing retired between them (doc/trace.rst, "Encoder"). With
// +trace_nmi_cause=<n> the bench raises nmi_i in the cycle after the retire port shows the
// first exception of cause n (mcause) and lowers it when the NMI's entry is on the retire port,
// so that the NMI is taken at the exception handler's first instruction. The test fails at once
// unless the record after that exception is the NMI's entry (the premise), and at the end when
// the exception never came; the program checks its own NMI count.
class ib_test_trace_nmi extends ib_test_trace;
  localparam bit [31:0] NmiCause = 32'h8000_0000;

  int unsigned nmi_cause;
  bit          armed;
  bit          wait_next;

  function new(ib_env env);
    super.new(env);
    armed = $value$plusargs("trace_nmi_cause=%d", nmi_cause);
    wait_next = 1'b0;
  endfunction

  virtual task run();
    if (!armed) begin
      fail("+trace_nmi_cause=<n> is not given");
      report();
      return;
    end
    fork
      nmi_thread();
    join_none
    super.run();
  endtask

  task nmi_thread();
    bit started;
    started = 1'b0;
    forever begin
      ib_if_pkg::ib_retire_t [1:0] r;
      @(env.probe.cb);
      if (!env.probe.cb.core_rst_n) continue;
      r = env.probe.cb.retire;
      for (int s = 0; s < 2; s++) begin
        if (!r[s].valid) continue;
        if (r[s].irq && r[s].cause == NmiCause) env.irq.set_nmi(1'b0);
        if (wait_next) begin
          wait_next = 1'b0;
          if (!(r[s].irq && r[s].cause == NmiCause)) begin
            fail($sformatf(
                 "the record after the exception is not the NMI's entry (pc 0x%08x)", r[s].pc));
          end
        end
        if (armed && r[s].trap && !r[s].irq && r[s].cause == nmi_cause) begin
          armed = 1'b0;
          wait_next = 1'b1;
          env.irq.set_nmi(1'b1);
          $display("[%0t] trace_nmi: exception %0d at 0x%08x: nmi_i raised", $time, nmi_cause,
                   r[s].pc);
        end
      end
      if (sampling) started = 1'b1;
      if (started && !sampling && armed) begin
        fail($sformatf("no exception of cause %0d was retired", nmi_cause));
        armed = 1'b0;
      end
    end
  endtask
endclass
