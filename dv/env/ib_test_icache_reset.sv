// ib_test_icache_reset: a core reset while an I-cache refill is in flight on the instruction
// master (doc/icache.rst: the tag walk runs again after reset). The program (+elf) runs code
// from Memory through the I-cache; after a random 300 to 3000 cycles the test waits until a read
// burst of the instruction master is accepted and not yet answered in full, asserts every
// reset at a random point of the clock period, holds it for 3 to 20 cycles, then loads the
// program again and runs it to its end under a freshly loaded model: every retirement after
// the reset is checked, so a fetch answered from a line or a beat of the cut refill fails the
// test. The test fails unless the reset met a running program with a refill in flight. The
// instruction master's agent settings are those of ib_test_icache (+imem_lat, +imem_ready).
class ib_test_icache_reset extends ib_test_icache;
  localparam longint unsigned WaitBurstCycles = 20000;

  function new(ib_env env);
    super.new(env);
  endfunction

  function bit refill_open();
    return env.imem.rd_pending.size() != 0 || env.imem.r_cur != null;
  endfunction

  virtual task run();
    bit ok;
    int unsigned run_before;
    longint unsigned waited;
    start_program(ok);
    if (!ok) begin
      report();
      return;
    end
    run_before = $urandom_range(3000, 300);
    repeat (run_before) begin
      @(env.ctrl.cb);
      if (env.scoreboard.failed) break;
    end
    waited = 0;
    while (!refill_open() && !env.scoreboard.failed && !env.scoreboard.done &&
           waited < WaitBurstCycles) begin
      @(env.ctrl.cb);
      waited++;
    end
    $display("ib_tb: reset after %0d + %0d cycles, %0d retired, %0d instruction bursts open",
             run_before, waited, env.scoreboard.retired,
             env.imem.rd_pending.size() + (env.imem.r_cur != null));
    if (env.scoreboard.failed) begin
      check_end();
      report();
      return;
    end
    if (env.scoreboard.done) fail("the program ended before the reset");
    if (env.scoreboard.retired == 0) fail("no instruction retired before the reset");
    if (!refill_open()) fail("no refill in flight at the reset");
    #($urandom_range(2352, 1));
    env.assert_reset();
    repeat ($urandom_range(20, 3)) @(env.ctrl.cb);
    env.scoreboard.restart();
    start_program(ok);
    if (ok) wait_end();
    memory_check();
    check_end();
    report();
  endtask
endclass
