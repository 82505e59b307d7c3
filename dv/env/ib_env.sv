// ib_env: the test bench environment. Builds the agents on the harness's interfaces, the
// retire monitor and the scoreboard, the DTCM wait, NMI and TCM store monitors, and gives the tests the
// common steps: reset, program load through the AXI slave port while the core is held, core
// start, and the collection of errors from every agent and from the fault outputs.
class ib_env;
  localparam longint unsigned LoadBudgetCycles = 200000;

  ib_tb_cfg            cfg;
  virtual ib_ctrl_if   ctrl;
  ib_axi_master_agent  host;
  ib_axi_mem_agent     imem;
  ib_axi_mem_agent     dmem;
  ib_mem_image         image;
  ib_mem_compare       mem_cmp;
  ib_periph_agent      periph;
  ib_irq_agent         irq;
  ib_apb_agent         apb;
  ib_checker           scoreboard;
  ib_retire_monitor    retire_mon;
  ib_dtcm_wait_monitor dtcm_mon;
  ib_cov_dtcm          cov_dtcm;
  ib_nmi_monitor       nmi_mon;
  ib_store_monitor     store_mon;
  ib_cov_dcache        cov_dcache;
  virtual ib_probe_if  probe;
  longint unsigned     start_cycle;
  string               load_error;
  string               fault_error;
  // Clear in the fault tests (ib_test_fault), which raise fatal events and the safe state on
  // purpose and check the fault collector themselves.
  bit                  fault_outputs_checked;

  function new(ib_tb_cfg cfg, virtual ib_ctrl_if ctrl, virtual ib_axi_if saxi,
               virtual ib_axi_if iaxi, virtual ib_axi_if daxi, virtual ib_periph_if pp,
               virtual ib_irq_if irq_vif, virtual ib_apb_if apb_vif, virtual ib_probe_if probe);
    this.cfg = cfg;
    this.ctrl = ctrl;
    this.probe = probe;
    host = new("saxi host", saxi, cfg);
    image = new();
    imem = new("iaxi memory", iaxi, cfg, 1'b1, image);
    dmem = new("daxi memory", daxi, cfg, 1'b0, image);
    // Traffic is expected once the unit behind a master is built: the I-cache (Memory) behind
    // the instruction master, the D-cache and its uncached and device paths behind the data
    // master (the model's region settings say which are).
    imem.traffic_allowed = cfg.model_setting["mem"] != 0;
    dmem.traffic_allowed = cfg.model_setting["mem"] != 0 || cfg.model_setting["uncached"] != 0 ||
        cfg.model_setting["device"] != 0;
    read_daxi_plusargs();
    periph = new("peripheral", pp, probe, cfg);
    irq = new("irq", irq_vif, cfg);
    apb = new("apb", apb_vif, cfg);
    scoreboard = new(cfg);
    retire_mon = new(probe, scoreboard);
    dtcm_mon = new(probe);
    cov_dtcm = new(probe);
    nmi_mon = new(probe);
    store_mon = new(probe, cfg);
    mem_cmp = new(probe, cfg, image);
    cov_dcache = new(probe);
    if ($test$plusargs("no_compare_cached")) mem_cmp.compare_cached = 1'b0;
    scoreboard.store_mon = store_mon;
    host.store_mon = store_mon;
    scoreboard.periph = periph;
    periph.store_mon = store_mon;
    start_cycle = 0;
    load_error = "";
    fault_error = "";
    fault_outputs_checked = 1'b1;
  endfunction

  // Data-master settings of a run: +daxi_latency=<n> (every burst answered after n cycles),
  // +daxi_forbid_base=<hex> +daxi_forbid_bytes=<n> (no request
  // may reach them), +daxi_slverr_base=<hex> +daxi_slverr_bytes=<n> and +daxi_decerr_base=<hex>
  // +daxi_decerr_bytes=<n> (every burst that touches them answers SLVERR or DECERR). The
  // words of the error windows are marked in the reference model after its load
  // (mark_error_windows): a load of them faults, and what is stored there is not compared.
  bit [31:0] daxi_err_base[$];
  bit [31:0] daxi_err_bytes[$];
  function void read_daxi_plusargs();
    bit [31:0] base;
    int unsigned bytes;
    if ($value$plusargs("daxi_latency=%d", bytes)) begin
      dmem.min_latency = bytes;
      dmem.max_latency = bytes;
    end
    if ($value$plusargs(
        "daxi_forbid_base=%h", base
      ) && $value$plusargs(
        "daxi_forbid_bytes=%d", bytes
      )) begin
      dmem.forbid_base = base;
      dmem.forbid_bytes = bytes;
    end
    if ($value$plusargs(
        "daxi_slverr_base=%h", base
      ) && $value$plusargs(
        "daxi_slverr_bytes=%d", bytes
      )) begin
      dmem.inject(base, bytes, ib_axi_mem_agent::InjSlvErr, 0);
      daxi_err_base.push_back(base);
      daxi_err_bytes.push_back(bytes);
    end
    if ($value$plusargs(
        "daxi_decerr_base=%h", base
      ) && $value$plusargs(
        "daxi_decerr_bytes=%d", bytes
      )) begin
      dmem.decerr_base = base;
      dmem.decerr_bytes = bytes;
      daxi_err_base.push_back(base);
      daxi_err_bytes.push_back(bytes);
    end
  endfunction

  function void mark_error_windows();
    foreach (daxi_err_base[i]) begin
      for (int unsigned a = 0; a < daxi_err_bytes[i]; a += 4) begin
        ib_model_poison(daxi_err_base[i] + a, 1'b1);
      end
    end
  endfunction

  function longint unsigned cycle();
    return retire_mon.cycle;
  endfunction

  // Drives the control inputs to their reset values and starts every agent. Called at time
  // 0: a reset whose random initial value is already low would never fall, and the
  // asynchronous resets would not act before the first clock edge (1177 ps), so each reset is
  // driven high for 1 ps first.
  task start();
    ctrl.rst_n = 1'b1;
    ctrl.por_rst_n = 1'b1;
    ctrl.dbg_rst_n = 1'b1;
    ctrl.wdt_rst_n = 1'b1;
    #1;
    ctrl.rst_n = 1'b0;
    ctrl.por_rst_n = 1'b0;
    ctrl.dbg_rst_n = 1'b0;
    ctrl.wdt_rst_n = 1'b0;
    ctrl.fetch_enable = 1'b0;
    ctrl.boot_addr = cfg.boot_addr;
    ctrl.hart_id = cfg.hart_id;
    scoreboard.open_trace();
    host.run();
    imem.run();
    dmem.run();
    periph.run();
    fork
      irq.run();
      apb.run();
      probe_thread();
    join_none
  endtask

  // At each core clock edge: the retire port, the DTCM request, the fault outputs. The fault
  // collector logs every error event (doc/fault.rst): fault_o may rise only after a TCM, the
  // D-cache, the load-store unit or an AXI master adapter has reported one or the peripheral
  // agent has answered with err; none of these is fatal but a TCM's partial store lost to a
  // double-bit error (ERR_SRC_TCM_RMW), retired stores lost by the D-cache and a write burst
  // cut by a core reset, and SAFE_EN resets to fatal events only, so the fatal and safe-state
  // outputs must stay low until such an event.
  task probe_thread();
    bit tcm_event_seen;
    bit rmw_fatal_seen;
    tcm_event_seen = 1'b0;
    rmw_fatal_seen = 1'b0;
    forever begin
      @(probe.cb);
      retire_mon.sample();
      store_mon.sample();
      dtcm_mon.sample();
      cov_dtcm.sample();
      nmi_mon.sample();
      cov_dcache.sample();
      // The log, fault_fatal_o and safe_state_o live on the power-on reset and are kept by a
      // core reset (doc/fault.rst, "Reset domains"), so what allows them is forgotten only on
      // the power-on reset: a fatal event logged before a core reset (a write burst that an
      // earlier core reset cut) still explains the outputs after it.
      if (!ctrl.por_rst_n) begin
        tcm_event_seen = 1'b0;
        rmw_fatal_seen = 1'b0;
      end
      for (int p = 0; p < 4; p++) begin
        if ((probe.cb.itcm_err_event[p].fatal &&
             probe.cb.itcm_err_event[p].src == ib_if_pkg::ERR_SRC_TCM_RMW) ||
            (probe.cb.dtcm_err_event[p].fatal &&
             probe.cb.dtcm_err_event[p].src == ib_if_pkg::ERR_SRC_TCM_RMW)) begin
          rmw_fatal_seen = 1'b1;
        end
        if (probe.cb.itcm_err_event[p].corrected || probe.cb.itcm_err_event[p].uncorrected ||
            probe.cb.dtcm_err_event[p].corrected || probe.cb.dtcm_err_event[p].uncorrected) begin
          tcm_event_seen = 1'b1;
        end
      end
      if (probe.cb.lsu_err_event.uncorrected || periph.err_answers != 0) tcm_event_seen = 1'b1;
      // Any corrected or uncorrected event at an input of the fault collector (the caches, the
      // timeout units of both AXI masters and of the peripheral port, the TCMs).
      foreach (probe.cb.fault_events[i]) begin
        if (probe.cb.fault_events[i].corrected || probe.cb.fault_events[i].uncorrected) begin
          tcm_event_seen = 1'b1;
        end
        // Retired stores that the D-cache lost (an error response to a write-back or a posted
        // store, stores merged into a failed refill, a dirty line dropped for a tag error)
        // are fatal events too, and so is a write burst that a core reset cut at the data
        // master (its W beats padded, doc/fault.rst): logged alone, it raises fault_o too.
        if (probe.cb.fault_events[i].fatal &&
            probe.cb.fault_events[i].src inside {ib_if_pkg::ERR_SRC_AXI_WRITE,
                                                 ib_if_pkg::ERR_SRC_AXI_READ,
                                                 ib_if_pkg::ERR_SRC_DCACHE}) begin
          rmw_fatal_seen = 1'b1;
        end
      end

      if (fault_outputs_checked && probe.cb.core_rst_n && fault_error == "" &&
          ((probe.cb.fault && !tcm_event_seen && !rmw_fatal_seen) ||
           ((probe.cb.fault_fatal || probe.cb.safe_state) && !rmw_fatal_seen))) begin
        fault_error = $sformatf(
          "fault output raised (fault %0d, fatal %0d, safe state %0d)",
          probe.cb.fault,
          probe.cb.fault_fatal,
          probe.cb.safe_state
        );
      end
    end
  endtask

  // Asserts every reset at once (the power-on reset too), asynchronously, and holds the core.
  function void assert_reset();
    ctrl.rst_n = 1'b0;
    ctrl.por_rst_n = 1'b0;
    ctrl.dbg_rst_n = 1'b0;
    ctrl.wdt_rst_n = 1'b0;
    ctrl.fetch_enable = 1'b0;
  endfunction

  // Holds the resets for hold_cycles core cycles, then releases them one by one at random
  // points of the core clock period (the power-on reset first, doc/integration.rst).
  task reset_dut(int unsigned hold_cycles);
    assert_reset();
    repeat (hold_cycles) @(ctrl.cb);
    #($urandom_range(2000, 1));
    ctrl.por_rst_n = 1'b1;
    #($urandom_range(2000, 1));
    ctrl.rst_n = 1'b1;
    #($urandom_range(9000, 1));
    ctrl.dbg_rst_n = 1'b1;
    #($urandom_range(19000, 1));
    ctrl.wdt_rst_n = 1'b1;
    repeat (4) @(ctrl.cb);
  endtask

  // Loads the program into the model and, through the AXI slave port, into the TCMs; then
  // reads the first burst of each segment back. Returns 0 on success.
  task load_program(output bit ok);
    int unsigned segment;
    int unsigned base;
    int unsigned bytes;
    ib_axi_txn   checks[$];
    ok = 1'b0;
    if (cfg.elf == "") begin
      load_error = "no program (+elf=<file>)";
      return;
    end
    void'(ib_model_configure("irq_sources", cfg.irq_sources));
    foreach (cfg.model_setting[key]) begin
      if (ib_model_configure(key, cfg.model_setting[key]) != 0) begin
        load_error = $sformatf("the reference model has no setting %s", key);
        return;
      end
    end
    if (ib_model_init(
        cfg.elf, cfg.boot_addr, cfg.hart_id, cfg.itcm_bytes, cfg.dtcm_bytes
      ) != 0) begin
      load_error = $sformatf("the reference model cannot load %s", cfg.elf);
      return;
    end
    mark_error_windows();
    segment = 0;
    while (ib_model_image_range(
      segment, base, bytes
    ) != 0) begin
      bit [31:0] addr;
      bit [31:0] stop;
      bit        first;
      if (bytes == 0) begin
        segment++;
        continue;
      end
      // Segments in Memory and Uncached memory go into the AXI masters' memory image.
      if (image.backs(base) && image.backs(base + bytes - 1)) begin
        for (int unsigned a = 0; a < bytes; a += 4) begin
          bit [31:0] word;
          word = ib_model_image_read(base + a);
          for (int unsigned b = 0; b < 4 && a + b < bytes; b++) begin
            image.write_byte(base + a + b, word[8*b+:8]);
          end
        end
        segment++;
        continue;
      end
      if (!cfg.in_tcm(base) || !cfg.in_tcm(base + bytes - 1)) begin
        load_error = $sformatf(
          "segment at 0x%08x (%0d bytes) is outside the TCMs, Memory and Uncached memory",
          base,
          bytes
        );
        return;
      end
      addr = base & ~(cfg.axi_data_bytes - 1);
      stop = base + bytes;
      first = 1'b1;
      while (addr < stop) begin
        ib_axi_txn   t;
        ib_axi_txn   rd;
        int unsigned beats;
        beats = (stop - addr + cfg.axi_data_bytes - 1) / cfg.axi_data_bytes;
        if (beats > 16) beats = 16;
        while (((addr & 32'hfff) + beats * cfg.axi_data_bytes) > 32'h1000) beats--;
        t = new(cfg.axi_data_bytes);
        t.write = 1'b1;
        t.id = 4'($urandom);
        t.addr = addr;
        t.len = 8'(beats - 1);
        t.burst = ib_axi_txn::BurstIncr;
        for (int unsigned n = 0; n < beats; n++) begin
          bit [63:0] beat;
          for (int unsigned w = 0; w < cfg.axi_data_bytes / 4; w++) begin
            beat[32*w+:32] = ib_model_image_read(addr + n * cfg.axi_data_bytes + 4 * w);
          end
          t.data.push_back(beat);
          t.strb.push_back(8'((1 << cfg.axi_data_bytes) - 1));
        end
        host.queue(t);
        if (first) begin
          rd = new(cfg.axi_data_bytes);
          rd.write = 1'b0;
          rd.id = 4'($urandom);
          rd.addr = addr;
          rd.len = t.len;
          rd.burst = ib_axi_txn::BurstIncr;
          rd.check_data = 1'b1;
          foreach (t.data[n]) rd.expected.push_back(t.data[n]);
          checks.push_back(rd);
          first = 1'b0;
        end
        addr = addr + beats * cfg.axi_data_bytes;
      end
      segment++;
    end
    // The TCM initializers hold the first requests for up to TcmBytes / 4 / TcmBanks cycles.
    host.wait_idle_for(LoadBudgetCycles, ok);
    if (ok) begin
      foreach (checks[i]) host.queue(checks[i]);
      host.wait_idle_for(LoadBudgetCycles, ok);
    end
    if (!ok) begin
      load_error =
        $sformatf("the slave port did not complete the load within %0d cycles", LoadBudgetCycles);
      return;
    end
    ok = 1'b0;
    if (host.errors != 0) begin
      load_error = host.first_error;
      return;
    end
    ok = 1'b1;
  endtask

  task start_core();
    @(ctrl.cb);
    #100;
    ctrl.fetch_enable = 1'b1;
    start_cycle = cycle() + 1;
  endtask

  // First error reported by an agent, or "".
  function string agent_error();
    if (host.errors != 0) return host.first_error;
    if (imem.errors != 0) return imem.first_error;
    if (dmem.errors != 0) return dmem.first_error;
    if (periph.errors != 0) return periph.first_error;
    if (apb.errors != 0) return apb.first_error;
    if (fault_error != "") return fault_error;
    if (store_mon.failed) return store_mon.fail_msg;
    return "";
  endfunction
endclass
