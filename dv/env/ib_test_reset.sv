// ib_test_reset: reset under traffic. The program runs with random DMA into the DMA window;
// after a random number of cycles every reset is asserted at a random point of the clock period
// with bursts in flight. While reset is held the slave port must drive no BVALID or RVALID.
// After the release the program is loaded again and must run cleanly to its end, with DMA
// running, every retirement checked against a freshly loaded model. The test fails unless the
// reset met a running program with DMA bursts in flight and DMA writes completed afterwards.
class ib_test_reset extends ib_test_base;
  function new(ib_env env);
    super.new(env);
  endfunction

  task start_dma();
    ib_model_add_volatile(cfg.dma_base, cfg.dma_bytes);
    env.host.dma_base = cfg.dma_base;
    env.host.dma_bytes = cfg.dma_bytes;
    env.host.dma_on = 1'b1;
  endtask

  virtual task run();
    bit ok;
    int unsigned run_cycles_before;
    int unsigned hold;
    longint unsigned dma_before;
    start_program(ok);
    if (!ok) begin
      report();
      return;
    end
    start_dma();
    run_cycles_before = $urandom_range(2000, 200);
    repeat (run_cycles_before) begin
      @(env.ctrl.cb);
      if (env.scoreboard.failed) break;
    end
    if (env.scoreboard.failed) begin
      check_end();
      report();
      return;
    end
    $display("ib_tb: reset after %0d cycles, %0d retired, %0d bursts outstanding",
             run_cycles_before, env.scoreboard.retired, env.host.outstanding());
    // The reset must meet a running program and DMA in flight, or the test checks nothing.
    if (env.scoreboard.done) fail("the program ended before the reset");
    if (env.scoreboard.retired == 0) fail("no instruction retired before the reset");
    if (env.host.outstanding() == 0) fail("no DMA burst in flight at the reset");
    dma_before = env.host.writes_done;
    #($urandom_range(2352, 1));
    env.host.dma_on = 1'b0;
    env.assert_reset();
    hold = $urandom_range(20, 3);
    repeat (hold) begin
      @(env.host.vif.mon_cb);
      if (env.host.vif.mon_cb.bvalid || env.host.vif.mon_cb.rvalid) begin
        fail("BVALID or RVALID on the slave port during reset");
      end
    end
    env.scoreboard.restart();
    start_program(ok);
    if (ok) begin
      start_dma();
      wait_end();
    end
    env.host.dma_on = 1'b0;
    // Bursts cut by the reset wrote bytes the model never heard of, and the rerun's model
    // starts from the program image again: the TCMs are not compared with it, only the AXI
    // memory image is.
    env.mem_cmp.compare_tcm = 1'b0;
    memory_check();
    check_end();
    if (ok && env.host.writes_done == dma_before) fail("no DMA write completed after the reset");
    $display("ib_tb: DMA writes completed after the reset: %0d", env.host.writes_done - dma_before);
    report();
  endtask
endclass
