// ib_test_reset: resets under traffic. The program runs with random DMA into the DMA window;
// after a random number of cycles a reset is asserted at a random point of the clock period
// with bursts in flight. +reset_kind= chooses it (doc/integration.rst, "Resets"):
//   por   every reset at once, the power-on reset too (default). While it is held the slave
//         port must drive no BVALID or RVALID. After the release the TCMs must hold zero
//         codewords outside the program image (the DMA window, which held DMA data before the
//         reset, is read through the SRAM backdoor); the program is loaded again and must run
//         cleanly to its end, with DMA running, against a freshly loaded model.
//   core  rst_ni alone, held 20 to 200 cycles, with DMA running through it and after it.
//   ndm   the debug module's ndmreset, set and cleared over the APB4 port, likewise.
// For core and ndm the core stays held after the reset (fetch_enable_i low) while the host
// keeps writing and reading; then every burst must have had its response, some of them while
// the core was in reset, and both TCMs and the AXI memory image must equal the model's memory
// (ib_mem_compare). A store that had retired but was still buffered when the reset came is
// lost with the store buffer (doc/lsu.rst); its word may differ from the model only in the
// store's bytes, and then takes the TCM's value in the model before the comparison. The test
// fails unless the reset met a running program with DMA bursts in flight.
class ib_test_reset extends ib_test_base;
  localparam bit [11:0] ADmcontrol = 12'h040;
  localparam bit [31:0] DmActive = 32'h0000_0001;
  localparam bit [31:0] DmNdmreset = 32'h0000_0002;
  localparam int unsigned DrainLimit = 20000;
  localparam int unsigned HostCycles = 2000;  // DMA with the core held after the reset

  string     kind;
  // Writes of the load-store unit into each TCM (0 ITCM, 1 DTCM) not matched by the store
  // monitor at the last edge before the reset: retired and still buffered, or done and not
  // retired. Word address, byte enables.
  bit [31:0] lost_addr[$];
  bit [3:0]  lost_be[$];

  function new(ib_env env);
    super.new(env);
    kind = "por";
    void'($value$plusargs("reset_kind=%s", kind));
  endfunction

  task start_dma();
    ib_model_add_volatile(cfg.dma_base, cfg.dma_bytes);
    env.host.dma_base = cfg.dma_base;
    env.host.dma_bytes = cfg.dma_bytes;
    env.host.dma_on = 1'b1;
  endtask

  // The DMA window's words through the SRAM backdoor: how many hold a value other than zero,
  // and how many are no codeword with at most one flipped bit.
  task window_nonzero(output int unsigned nonzero, output int unsigned bad);
    bit [31:0] data;
    bit        ok;
    nonzero = 0;
    bad = 0;
    for (bit [31:0] a = cfg.dma_base; a < cfg.dma_base + cfg.dma_bytes; a += 4) begin
      env.mem_cmp.tcm_word(a, data, ok);
      if (!ok) bad++;
      else if (data != 0) nonzero++;
    end
  endtask

  // The store monitor's unmatched TCM writes, taken after the monitor's update of this edge.
  function void note_lost();
    lost_addr.delete();
    lost_be.delete();
    for (int t = 0; t < 2; t++) begin
      foreach (env.store_mon.exp_addr[t][i]) begin
        lost_addr.push_back(env.store_mon.exp_addr[t][i]);
        lost_be.push_back(env.store_mon.exp_be[t][i]);
      end
      foreach (env.store_mon.obs_addr[t][i]) begin
        lost_addr.push_back(env.store_mon.obs_addr[t][i]);
        lost_be.push_back(env.store_mon.obs_be[t][i]);
      end
    end
  endfunction

  // The words of lost writes: outside their bytes they must equal the model; in their bytes
  // the TCM's value is taken into the model.
  task settle_lost();
    bit [31:0] mask[bit [31:0]];
    foreach (lost_addr[i]) begin
      bit [31:0] w;
      w = {lost_addr[i][31:2], 2'b00};
      if (!mask.exists(w)) mask[w] = '0;
      for (int b = 0; b < 4; b++) if (lost_be[i][b]) mask[w][8*b+:8] = 8'hFF;
    end
    foreach (mask[w]) begin
      bit [31:0] rtl;
      bit [31:0] model;
      bit        ok;
      env.mem_cmp.tcm_word(w, rtl, ok);
      void'(ib_model_read_word(w, model));
      if (!ok) begin
        fail($sformatf("word 0x%08x of a write lost at the reset is not a codeword", w));
      end else if ((rtl & ~mask[w]) != (model & ~mask[w])) begin
        fail($sformatf(
             "word 0x%08x of a write lost at the reset: 0x%08x, model 0x%08x outside mask 0x%08x",
             w,
             rtl,
             model,
             mask[w]
             ));
      end else if (rtl != model) begin
        ib_model_mem_write(w, rtl, 32'hF);
      end
    end
    $display("ib_tb: %0d writes of the load-store unit were cut by the reset (%0d words)",
             lost_addr.size(), mask.size());
  endtask

  task apb_dmcontrol(bit [31:0] value);
    bit [31:0]   rdata;
    bit          slverr;
    bit          timeout;
    int unsigned waited;
    env.apb.transfer(1'b1, ADmcontrol, value, 4'hF, rdata, slverr, timeout, waited);
    if (slverr || timeout) fail($sformatf("dmcontrol write 0x%08x: PSLVERR or no PREADY", value));
  endtask

  // The power-on reset: every reset at once; then the initialized TCMs and a full rerun.
  task run_por();
    bit ok;
    int unsigned hold;
    int unsigned nonzero;
    int unsigned bad;
    longint unsigned dma_before;
    window_nonzero(nonzero, bad);
    if (nonzero == 0) fail("premise: the DMA window held no data before the power-on reset");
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
      window_nonzero(nonzero, bad);
      if (nonzero != 0 || bad != 0) begin
        fail($sformatf(
             "after the power-on reset the DMA window holds %0d words other than zero, %0d %s",
             nonzero,
             bad,
             "that are no codeword"
             ));
      end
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
  endtask

  // A core reset alone (rst_ni or ndmreset) under DMA: contents kept, every burst answered.
  task run_core();
    int unsigned hold;
    longint unsigned in_reset_before;
    longint unsigned in_reset_done;
    bit          drained;
    string       err;
    bit          ndm_written;
    if (kind == "ndm") apb_dmcontrol(DmActive);
    // The store monitor's unmatched writes at the last edge before the core reset are lost.
    // The core reset asserts at a clock edge a few cycles after its request (rst_ni or
    // ndmreset, doc/integration.rst), so they are noted at every edge until it is seen.
    if (kind == "core") begin
      @(env.ctrl.cb);
      #1;
      note_lost();
      #($urandom_range(2300, 1));
      ctrl_core_reset(1'b0);
      forever begin
        @(env.ctrl.cb);
        if (!env.probe.cb.core_rst_n) break;
        #1;
        note_lost();
      end
    end else begin
      ndm_written = 1'b0;
      fork
        begin
          apb_dmcontrol(DmActive | DmNdmreset);
          ndm_written = 1'b1;
        end
      join_none
      forever begin
        @(env.ctrl.cb);
        if (!env.probe.cb.core_rst_n) break;
        #1;
        note_lost();
      end
    end
    env.ctrl.fetch_enable = 1'b0;
    in_reset_before = env.host.writes_done + env.host.reads_done;
    hold = $urandom_range(200, 20);
    repeat (hold) @(env.ctrl.cb);
    if (kind == "core") begin
      #($urandom_range(2352, 1));
      ctrl_core_reset(1'b1);
    end else begin
      wait (ndm_written);
      apb_dmcontrol(DmActive);
    end
    while (!env.probe.cb.core_rst_n) @(env.ctrl.cb);
    in_reset_done = env.host.writes_done + env.host.reads_done - in_reset_before;
    $display("ib_tb: core reset (%s) held %0d cycles and more; %0d host bursts ended meanwhile",
             kind, hold, in_reset_done);
    if (in_reset_done == 0) fail("no host burst was answered while the core was in reset");
    repeat (HostCycles) @(env.ctrl.cb);
    env.host.dma_on = 1'b0;
    env.host.wait_idle_for(64'(DrainLimit), drained);
    if (!drained) begin
      fail($sformatf(
           "%0d host bursts still without a response %0d cycles after the last",
           env.host.outstanding(),
           DrainLimit
           ));
    end
    err = env.agent_error();
    if (err != "") fail(err);
    if (env.scoreboard.failed) fail(env.scoreboard.fail_msg);
    if (failed) return;
    repeat (DrainCycles) @(env.ctrl.cb);
    settle_lost();
    env.mem_cmp.compare(err);
    if (err != "") fail(err);
  endtask

  function void ctrl_core_reset(bit release_it);
    env.ctrl.rst_n = release_it;
    if (!release_it) env.ctrl.fetch_enable = 1'b0;
  endfunction

  virtual task run();
    bit ok;
    int unsigned run_cycles_before;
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
    $display("ib_tb: %s reset after %0d cycles, %0d retired, %0d bursts outstanding", kind,
             run_cycles_before, env.scoreboard.retired, env.host.outstanding());
    // The reset must meet a running program and DMA in flight, or the test checks nothing.
    if (env.scoreboard.done) fail("the program ended before the reset");
    if (env.scoreboard.retired == 0) fail("no instruction retired before the reset");
    if (env.host.outstanding() == 0) fail("no DMA burst in flight at the reset");
    case (kind)
      "por": run_por();
      "core", "ndm": run_core();
      default: fail($sformatf("unknown +reset_kind=%s", kind));
    endcase
    report();
  endtask
endclass
