// fe_test_icache_rate: fetch rate through the I-cache port at a fixed latency. Straight-line
// code in segments of different 16/32-bit mixes in the Memory region; the I-cache port is
// always ready and answers every request exactly `latency` cycles after it (no errors);
// decode takes two instructions every cycle. As on the ITCM (fe_test_throughput), every cycle
// of the window must offer two instructions: the response FIFO's credits, not the
// realignment buffer's space, limit the blocks outstanding. Prints the delivered IPC.
class fe_test_icache_rate extends fe_test;
  int unsigned num_instrs;
  int unsigned latency;

  function new(string name, int unsigned latency);
    super.new(name);
    this.latency = latency;
    num_instrs = 12000;
  endfunction

  virtual function void build(fe_env env);
    env.prog.outside_faults = 1'b0;
    env.prog.build_straight_mixed(ib_pkg::MemBase + 32'h1000 + 2 * $urandom_range(0, 64),
                                  num_instrs);
    env.itcm.icache_data = 1'b1;
    env.itcm.icache_busy_percent = 0;
    env.itcm.icache_min_latency = latency;
    env.itcm.icache_max_latency = latency;
    env.consumer.ready_percent = 100;
    env.consumer.ready0_percent = 0;
    env.sb.strict_no_spurious = 1'b1;
    env.occupancy_enable = 1'b1;
    env.warmup_deliveries = 1;
  endfunction

  virtual task run(fe_env env);
    env.reset_dut(4);
    while (!env.measure_done && env.cycle < 8 * num_instrs) env.step();
    env.run(200);
  endtask

  virtual function bit passed(fe_env env);
    int unsigned window;
    int unsigned delivered;
    window = env.cycles_by_count[0] + env.cycles_by_count[1] + env.cycles_by_count[2];
    delivered = env.cycles_by_count[1] + 2 * env.cycles_by_count[2];
    $display("frontend_icache_ipc_latency%0d: %0.3f (%0d instructions in %0d cycles)", latency,
             real'(delivered) / real'(window), delivered, window);
    $display("frontend_dual_offer_when_ready: %0d of %0d cycles with decode ready for two (%s)",
             env.ready2_dual, env.ready2_cycles, "target: all");
    if (!env.measure_done) $display("ERROR frontend: the closing jump was never delivered");
    if (env.ready2_dual != env.ready2_cycles) begin
      $display("ERROR frontend: %0d cycles offered fewer than two with decode ready for two",
               env.ready2_cycles - env.ready2_dual);
    end
    return env.measure_done && (env.ready2_cycles > num_instrs / 4) &&
           (env.ready2_dual == env.ready2_cycles);
  endfunction
endclass
