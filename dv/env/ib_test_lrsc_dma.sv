// ib_test_lrsc_dma: LR/SC against slave-port (DMA) writes into DTCM. The program
// (dv/tests/cases/lrsc_dma.S) holds a reservation and asks, through the mailbox of
// ib_test_ecc (operation DMA_WRITE), for a slave write to the reserved word, to the other word
// of its 8-byte block, or to another block, before its SC; the reference model is told of each
// write when it completes and decides whether the SC succeeds (doc/lsu.rst, "LR/SC and AMOs":
// a snooped slave write to the reserved 8-byte block clears the reservation). Meanwhile the
// host keeps random DMA traffic running in the DMA window at the top of DTCM (volatile for
// the model), so that the snoop sees unrelated writes as well. Passes when the program passes,
// the model agrees with every retirement (SC results and the words written), at least
// MinDmaWrites mailbox writes ran, and no TCM error event appeared (nothing is injected).
class ib_test_lrsc_dma extends ib_test_ecc;
  localparam int unsigned MinDmaWrites = 4;

  function new(ib_env env);
    super.new(env);
  endfunction

  virtual task run();
    bit ok;
    start_program(ok);
    if (ok) begin
      ib_model_add_volatile(cfg.dma_base, cfg.dma_bytes);
      env.host.dma_base = cfg.dma_base;
      env.host.dma_bytes = cfg.dma_bytes;
      env.host.dma_outstanding = 2;
      env.host.dma_error_pct = 0;
      env.host.dma_on = 1'b1;
      fork
        monitor_thread();
        mailbox_thread();
      join_none
      wait_end();
      env.host.dma_on = 1'b0;
      mailbox_stop = 1'b1;
    end
    memory_check();
    check_end();
    // The test's own end checks once the program has passed (else its code is the reason).
    if (ok && !failed) end_checks();
    ecc_report();
    report();
  endtask

  virtual task end_checks();
    int unsigned writes;
    longint unsigned limit;
    limit = env.cycle() + OpBudgetCycles;
    while (!env.host.idle() && env.cycle() < limit) @(env.ctrl.cb);
    if (!env.host.idle()) fail("DMA bursts still outstanding at the end");
    super.end_checks();
    writes = ops_of.exists(OpDmaWrite) ? ops_of[OpDmaWrite] : 0;
    if (writes < MinDmaWrites) begin
      fail($sformatf("%0d mailbox DMA writes ran, expected at least %0d", writes, MinDmaWrites));
    end
    if (errmon.n_events != 0) fail($sformatf("%0d TCM error events", errmon.n_events));
  endtask
endclass
