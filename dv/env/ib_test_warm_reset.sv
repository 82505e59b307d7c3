// ib_test_warm_reset: core resets (rst_ni, or the debug module's ndmreset) at random cycles
// while the program warm_reset keeps both AXI masters busy, with the AXI4 checkers of both
// memory agents on; the agents and their memory live on the power-on reset, which is never
// asserted after the start. Each of +warm_resets=<n> resets (default 60) waits a random
// +warm_gap=<min>:<max> cycles (default 300:3000), then until a burst of the kind it targets
// (in turn: a refill, a write-back, an uncached store, a prefetch) is in flight on the pins,
// and asserts the reset at a random point of the clock period, +warm_kind=core, ndm or mixed
// (default core). rst_ni is held 3 to 40 cycles; ndmreset is set and cleared over the APB4
// port. After each reset the agents must answer every burst they accepted (a write burst cut
// before its last W beat never completes and is a protocol error), the test clears the
// program's Memory and Uncached buffers in the memory image, reloads the TCMs and the
// reference model and starts the program again; every fetch and load of the new run is checked
// by the model. The last run ends the program (warm_passes set to 2 through the slave port)
// and is followed by the end-of-test memory compare. Figures: warm_reset_runs (resets that met
// a running program with a burst in flight), warm_reset_protocol_errors (AXI4 rules broken on
// either master, bursts never completed) and warm_reset_corruptions (runs in which the model
// found a wrong fetch or load, or the program a wrong word it had stored: a device load's value
// comes from the bus).
class ib_test_warm_reset extends ib_test_base;
  localparam bit [11:0] ADmcontrol = 12'h040;
  localparam bit [31:0] DmActive = 32'h0000_0001;
  localparam bit [31:0] DmNdmreset = 32'h0000_0002;
  localparam int unsigned FlightWaitCycles = 5000;  // for the targeted burst kind
  localparam int unsigned MinRuns = 50;  // resets with a burst in flight that it needs
  localparam int unsigned DrainCycles = 4000;  // for the agents to answer after a reset
  localparam int unsigned StallCycles = 20000;  // a run without a retirement has hung
  localparam int unsigned LastPasses = 2;
  localparam bit [31:0] CachedBase = 32'h8010_0000;
  localparam int unsigned CachedBytes = 32'h10000;
  localparam bit [31:0] UncachedBase = 32'hC000_1000;
  localparam int unsigned UncachedBytes = 64;
  localparam int unsigned Targets = 4;
  localparam string TargetName[Targets] = '{"refill", "write-back", "uncached store", "prefetch"};

  string           kind;
  int unsigned     resets;
  int unsigned     gap_min;
  int unsigned     gap_max;
  int unsigned     runs;          // resets that met a running program and a burst in flight
  int unsigned     met[Targets];  // resets with the targeted kind in flight
  int unsigned     protocol_errors;
  int unsigned     corruptions;
  int unsigned     hangs;
  int unsigned     stuck_bursts;
  bit [31:0]       passes_addr;

  function new(ib_env env);
    string gap;
    super.new(env);
    kind = "core";
    resets = 60;
    gap_min = 300;
    gap_max = 3000;
    void'($value$plusargs("warm_kind=%s", kind));
    void'($value$plusargs("warm_resets=%d", resets));
    if ($value$plusargs("warm_gap=%s", gap)) void'($sscanf(gap, "%d:%d", gap_min, gap_max));
    runs = 0;
    protocol_errors = 0;
    corruptions = 0;
    hangs = 0;
    stuck_bursts = 0;
    foreach (met[i]) met[i] = 0;
  endfunction

  task apb_dmcontrol(bit [31:0] value);
    bit [31:0]   rdata;
    bit          slverr;
    bit          timeout;
    int unsigned waited;
    env.apb.transfer(1'b1, ADmcontrol, value, 4'hF, rdata, slverr, timeout, waited);
    if (slverr || timeout) fail($sformatf("dmcontrol write 0x%08x: PSLVERR or no PREADY", value));
  endtask

  // Whether a burst of target kind k is in flight on the pins (accepted and not answered).
  function bit in_flight(int unsigned k);
    ib_axi_mem_agent d;
    ib_axi_mem_agent i;
    d = env.dmem;
    i = env.imem;
    case (k)
      0: begin
        foreach (d.rd_pending[n]) if (d.kind_of(d.rd_pending[n]) == d.KindRefill) return 1'b1;
        if (d.r_cur != null && d.kind_of(d.r_cur) == d.KindRefill) return 1'b1;
        foreach (i.rd_pending[n]) if (i.kind_of(i.rd_pending[n]) == i.KindRefill) return 1'b1;
        return i.r_cur != null && i.kind_of(i.r_cur) == i.KindRefill;
      end
      1: begin
        foreach (d.wr_addr_q[n]) if (d.kind_of(d.wr_addr_q[n]) == d.KindWriteBack) return 1'b1;
        foreach (d.wr_pending[n]) if (d.kind_of(d.wr_pending[n]) == d.KindWriteBack) return 1'b1;
        return 1'b0;
      end
      2: begin
        foreach (d.wr_addr_q[n]) begin
          if (d.kind_of(d.wr_addr_q[n]) == d.KindUncachedStore) return 1'b1;
        end
        foreach (d.wr_pending[n]) begin
          if (d.kind_of(d.wr_pending[n]) == d.KindUncachedStore) return 1'b1;
        end
        return 1'b0;
      end
      default: begin
        foreach (i.rd_pending[n]) if (i.kind_of(i.rd_pending[n]) == i.KindPrefetch) return 1'b1;
        return i.r_cur != null && i.kind_of(i.r_cur) == i.KindPrefetch;
      end
    endcase
  endfunction

  function bit any_in_flight();
    for (int unsigned k = 0; k < Targets; k++) if (in_flight(k)) return 1'b1;
    return 1'b0;
  endfunction

  function bit agent_busy(ib_axi_mem_agent a);
    return a.rd_pending.size() != 0 || a.r_cur != null || a.wr_addr_q.size() != 0 ||
        a.wr_pending.size() != 0 || a.b_cur != null;
  endfunction

  function int unsigned checker_errors();
    return env.imem.chk.errors + env.dmem.chk.errors;
  endfunction

  // One reset of the chosen kind; returns once the core has left it.
  task core_reset(string k);
    int unsigned hold;
    hold = $urandom_range(40, 3);
    if (k == "core") begin
      #($urandom_range(2352, 1));
      env.ctrl.rst_n = 1'b0;
      env.ctrl.fetch_enable = 1'b0;
      repeat (hold) @(env.ctrl.cb);
      #($urandom_range(2352, 1));
      env.ctrl.rst_n = 1'b1;
    end else begin
      env.ctrl.fetch_enable = 1'b0;
      apb_dmcontrol(DmActive | DmNdmreset);
      repeat (hold) @(env.ctrl.cb);
      apb_dmcontrol(DmActive);
    end
    while (!env.probe.cb.core_rst_n) @(env.ctrl.cb);
  endtask

  // The agents answer every burst accepted before the reset; a burst still open after
  // DrainCycles never will be (its write data was cut).
  task drain();
    int unsigned waited;
    waited = 0;
    while ((agent_busy(
      env.imem
    ) || agent_busy(
      env.dmem
    )) && waited < DrainCycles) begin
      @(env.ctrl.cb);
      waited++;
    end
    if (agent_busy(env.imem) || agent_busy(env.dmem)) begin
      stuck_bursts++;
      $display("ib_tb: %0d cycles after the reset: data master %0d reads, %0d writes waiting %s",
               DrainCycles, env.dmem.rd_pending.size() + (env.dmem.r_cur != null),
               env.dmem.wr_addr_q.size(), "for W beats, first at");
      $display("ib_tb: 0x%08x, %0d writes waiting for BREADY; instruction master %0d reads",
               env.dmem.wr_addr_q.size() != 0 ? env.dmem.wr_addr_q[0].addr : 32'h0,
               env.dmem.wr_pending.size() + (env.dmem.b_cur != null),
               env.imem.rd_pending.size() + (env.imem.r_cur != null));
    end
  endtask

  // Clears the program's buffers in the memory image (the model holds zero there after its
  // load), so that what a reset left there is not compared.
  function void clear_buffers();
    for (int unsigned a = 0; a < CachedBytes; a++) env.image.write_byte(CachedBase + a, 8'h00);
    for (int unsigned a = 0; a < UncachedBytes; a++) env.image.write_byte(UncachedBase + a, 8'h00);
  endfunction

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

  task set_passes(bit [31:0] passes);
    write_word(passes_addr, passes);
  endtask

  // Reload of the TCMs and the model, then the start of a new run.
  task restart(bit last, output bit ok);
    // A mismatch of the run before is counted (corruptions); the new run is checked afresh.
    env.scoreboard.failed = 1'b0;
    env.scoreboard.fail_msg = "";
    env.scoreboard.restart();
    zero_dtcm();
    env.load_program(ok);
    if (!ok) begin
      fail($sformatf("program load after a reset: %s", env.load_error));
      return;
    end
    if (ib_model_symbol_prefix("warm_passes", 0, passes_addr) == 0) begin
      fail("the program has no symbol warm_passes");
      ok = 1'b0;
      return;
    end
    if (last) set_passes(LastPasses);
    set_nmi_hook();
    env.start_core();
  endtask

  // Points the start-up code's trap hook at the program's warm_nmi_hook: a fault NMI pending
  // after the reset (a lost write is a fatal event) is taken as soon as the start-up code
  // enables the NMI, before it clears .bss and before main can install a hook.
  task set_nmi_hook();
    set_trap_hook("warm_nmi_hook");
  endtask

  // Runs until the reset point; returns 0 if the run already failed or hung.
  task run_until_reset(int unsigned target, output bit met_target);
    int unsigned gap;
    int unsigned waited;
    longint unsigned last_retired;
    longint unsigned still;
    gap = $urandom_range(gap_max, gap_min);
    met_target = 1'b0;
    last_retired = env.scoreboard.retired;
    still = 0;
    for (int unsigned c = 0; c < gap + FlightWaitCycles; c++) begin
      @(env.ctrl.cb);
      if (env.scoreboard.failed || env.scoreboard.done) return;
      if (env.scoreboard.retired != last_retired) begin
        last_retired = env.scoreboard.retired;
        still = 0;
      end else if (++still > 64'(StallCycles)) begin
        hangs++;
        return;
      end
      if (c >= gap && in_flight(target)) begin
        met_target = 1'b1;
        return;
      end
    end
  endtask

  // The last run: to its end, a model mismatch, or StallCycles without a retirement.
  task wait_last_run();
    longint unsigned last_retired;
    longint unsigned still;
    last_retired = env.scoreboard.retired;
    still = 0;
    while (!env.scoreboard.done && !env.scoreboard.failed) begin
      @(env.ctrl.cb);
      if (env.scoreboard.retired != last_retired) begin
        last_retired = env.scoreboard.retired;
        still = 0;
      end else if (++still > 64'(StallCycles)) begin
        hangs++;
        break;
      end
    end
  endtask

  virtual task run();
    bit ok;
    int unsigned errors_before;
    if (kind != "core" && kind != "ndm" && kind != "mixed") begin
      fail($sformatf("unknown +warm_kind=%s", kind));
      report();
      return;
    end
    env.reset_dut(8);
    env.load_program(ok);
    if (!ok) begin
      fail($sformatf("program load: %s", env.load_error));
      report();
      return;
    end
    if (ib_model_symbol_prefix("warm_passes", 0, passes_addr) == 0) begin
      fail("the program has no symbol warm_passes");
      report();
      return;
    end
    if (resets == 0) set_passes(LastPasses);
    env.start_core();
    if (kind != "core") apb_dmcontrol(DmActive);
    for (int unsigned r = 0; r < resets && !failed; r++) begin
      bit met_target;
      bit busy;
      string k;
      int unsigned target;
      target = r % Targets;
      k = kind == "mixed" ? (($urandom_range(1) == 0) ? "core" : "ndm") : kind;
      errors_before = checker_errors();
      run_until_reset(target, met_target);
      if (env.scoreboard.failed) begin
        corruptions++;
        $display("ib_tb: run %0d: %s", r, env.scoreboard.fail_msg);
      end else if (env.scoreboard.done && env.scoreboard.exit_value != 32'h1) begin
        // The program's own check of a word it stored (a device load, which the model takes
        // from the bus) found it wrong.
        corruptions++;
        $display("ib_tb: run %0d: the program ended with tohost 0x%08x", r,
                 env.scoreboard.exit_value);
      end else if (env.scoreboard.done) begin
        fail($sformatf("the program ended before reset %0d", r));
        break;
      end
      busy = any_in_flight();
      if (env.scoreboard.retired != 0 && busy && !env.scoreboard.failed) runs++;
      if (met_target) met[target]++;
      if (cfg.verbose) begin
        $display("ib_tb: reset %0d (%s) at cycle %0d, %0d retired, %s %s in flight", r, k,
                 env.cycle(), env.scoreboard.retired, TargetName[target], met_target ? "" : "not");
      end
      core_reset(k);
      drain();
      protocol_errors += checker_errors() - errors_before;
      clear_buffers();
      restart(r + 1 == resets, ok);
      if (!ok) break;
    end
    if (!failed) begin
      errors_before = checker_errors();
      wait_last_run();
      protocol_errors += checker_errors() - errors_before;
      if (env.scoreboard.failed) corruptions++;
    end
    protocol_errors += stuck_bursts;
    report_figures();
    // The figure's premise: at least MinRuns resets met a burst in flight (a reset whose wait
    // for its kind of burst ran out is still checked, but does not count).
    if (runs < MinRuns) begin
      fail($sformatf(
           "%0d of %0d resets met a burst in flight, fewer than %0d", runs, resets, MinRuns));
    end
    foreach (met[t]) begin
      if (resets >= 2 * Targets && met[t] == 0) begin
        fail($sformatf("no reset met a %s in flight", TargetName[t]));
      end
    end
    if (hangs != 0) fail($sformatf("%0d runs stopped retiring", hangs));
    if (protocol_errors != 0) begin
      fail($sformatf(
           "%0d AXI4 protocol errors around the resets (first: %s)",
           protocol_errors,
           first_protocol_error()
           ));
    end
    if (corruptions != 0) fail($sformatf("%0d runs retired a wrong fetch or load", corruptions));
    // The checkers and agents report their first error through agent_error too; the figures
    // above already count them.
    memory_check();
    check_end();
    report();
  endtask

  function string first_protocol_error();
    if (env.imem.chk.errors != 0) return env.imem.chk.first_error;
    if (env.dmem.chk.errors != 0) return env.dmem.chk.first_error;
    if (stuck_bursts != 0) return "a burst accepted before a reset was never completed";
    return "none";
  endfunction

  function void report_figures();
    $display("ib_tb: resets met a refill %0d, a write-back %0d, an uncached store %0d, a %s %0d",
             met[0], met[1], met[2], "prefetch", met[3]);
    ib_bench_stats::metric_line("warm_reset_runs", $sformatf("%0d", runs), ">= 50", runs >= 50);
    ib_bench_stats::metric_line("warm_reset_protocol_errors", $sformatf("%0d", protocol_errors),
                                "0", protocol_errors == 0);
    ib_bench_stats::metric_line("warm_reset_corruptions", $sformatf("%0d", corruptions), "0",
                                corruptions == 0);
  endfunction
endclass
