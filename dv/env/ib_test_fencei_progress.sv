// ib_test_fencei_progress: bounded progress of a fence.i that interrupts abandon again and again
// (doc/integration.rst, "Interrupts": at most 1 + ceil((Sd + Si) / (v - h)) attempts per fence.i
// when handlers put back at most h sets and every attempt finishes at least v set visits). The
// program (dv/tests/cases/fencei_progress.S) loops over fence.i with a peripheral store of its
// count; its handler of level source 0 (ITCM) dirties one line of Memory (h = 1) and lowers the
// line by a store to IB_TB_IRQ_CLR. The test raises irq_i[0] every Intervals[p] cycles, Raises
// times per phase p, from the start word on; it lowers it when the clear store retires. The
// 300-cycle phase is shorter than one uninterrupted fence.i on channel (64 D-cache sets at four
// cycles, 64 I-cache sets, the drain), so that attempts that start over fail there too.
// At the retire port an entry whose mepc is the loop's fence.i ends an abandoned attempt, a
// retirement of that fence.i a completed one (its phase: that of the interval it falls in).
// v of a phase, a lower bound from the specification's costs: an interval of T cycles leaves at
// least T - EntryCycles - HandlerMaxCycles - WbDrainCycles cycles to the attempt (entry within
// the specification's 20 cycles, the handler from its entry record to its mret, the final
// drain of the write-back buffer, which waits for a 60-cycle write response), and every visit
// is charged the D-cache set's cost of DcacheSetCycles (an I-cache set costs less): v = 192,
// 92 and 17 for 1,000, 600 and 300 cycles; bound 4, 7 and 33 on ftl, 2, 3 and 9 on channel.
// Checked:
// per phase, no run of consecutive abandoned attempts reaches the phase's bound B (a completion
// within B attempts) and at least floor(Raises / B) - 1 completions; every raise entered once
// (Raises per phase), each within 20 cycles of its capture; every handler within
// HandlerMaxCycles (premise of v); each loop store carries the count of completions seen; the
// program's end checks; every retirement is checked by the model.
class ib_test_fencei_progress extends ib_test_base;
  localparam int unsigned Phases = 3;
  localparam int unsigned Intervals[Phases] = '{1000, 600, 300};
  localparam int unsigned Raises = 32;
  localparam int unsigned EntryCycles = 20;
  localparam int unsigned HandlerMaxCycles = 80;
  localparam int unsigned WbDrainCycles = 130;
  localparam int unsigned DcacheSetCycles = 4;
  localparam int unsigned HandlerSets = 1;
  localparam bit [31:0] IrqCtrlCause = 32'h8000_000B;
  localparam bit [31:0] MretRaw = 32'h3020_0073;
  localparam bit [31:0] FenceiRaw = 32'h0000_100F;
  localparam bit [31:0] LoopWord = 32'h4000_0104;

  longint unsigned now;
  bit              started;
  bit [31:0]       fencei_pc;
  int unsigned     sets_d;
  int unsigned     sets_i;
  int unsigned     visits[Phases];
  int unsigned     bound[Phases];
  // Requests
  int unsigned     raised;
  longint unsigned next_raise;
  bit              line_high;
  longint unsigned captured;       // edge that captured the last raise high (0: not yet)
  bit              entry_due;      // the last raise has not been entered yet
  int unsigned     clears;
  int unsigned     entries[Phases];
  int unsigned     entries_unmatched;
  int unsigned     premise_misses;
  string           premise_msg;
  // Handlers
  bit              in_handler;
  bit              first_due;      // the handler's first instruction is awaited
  longint unsigned entry_cycle;
  int              worst_latency;
  int              worst_handler;
  // fence.i attempts
  int unsigned     abandon_run;    // abandoned attempts since the last completion
  int unsigned     completions[Phases];
  int unsigned     abandoned[Phases];
  int unsigned     worst_run[Phases];   // largest run at an abandonment in the phase
  int unsigned     worst_attempts[Phases];  // largest attempts of a completion in the phase
  int unsigned     completed_total;
  int unsigned     store_mismatches;

  function new(ib_env env);
    super.new(env);
    now = 0;
    started = 1'b0;
    fencei_pc = '0;
    raised = 0;
    next_raise = 0;
    line_high = 1'b0;
    captured = 0;
    entry_due = 1'b0;
    clears = 0;
    entries_unmatched = 0;
    premise_misses = 0;
    premise_msg = "";
    in_handler = 1'b0;
    first_due = 1'b0;
    entry_cycle = 0;
    worst_latency = -1;
    worst_handler = -1;
    abandon_run = 0;
    completed_total = 0;
    store_mismatches = 0;
    for (int p = 0; p < Phases; p++) begin
      entries[p] = 0;
      completions[p] = 0;
      abandoned[p] = 0;
      worst_run[p] = 0;
      worst_attempts[p] = 0;
    end
    set_bounds();
  endfunction

  // Set counts of the configuration's caches, v and the bound of each phase.
  function void set_bounds();
    ib_pkg::ib_cfg_t c;
    c = (cfg.cfg_name == "channel") ? ib_pkg::IbCfgChannel : ib_pkg::IbCfgFtl;
    sets_d = c.DcacheBytes / (c.DcacheWays * c.DcacheLineBytes);
    sets_i = c.IcacheBytes / (c.IcacheWays * c.IcacheLineBytes);
    for (int p = 0; p < Phases; p++) begin
      int unsigned net;
      visits[p] = (Intervals[p] - EntryCycles - HandlerMaxCycles - WbDrainCycles) /
          DcacheSetCycles;
      net = visits[p] - HandlerSets;
      bound[p] = 1 + (sets_d + sets_i + net - 1) / net;
    end
  endfunction

  virtual task run();
    bit ok;
    start_program(ok);
    if (ok && ib_model_symbol_prefix("fp_fencei", 0, fencei_pc) == 0) begin
      fail("the program has no symbol fp_fencei");
      ok = 1'b0;
    end
    if (ok) begin
      drive_until_end();
      env.irq.set_irq(0, 1'b0);
    end
    memory_check();
    check_end();
    if (ok) check_progress();
    report();
  endtask

  function int unsigned raise_phase(int unsigned k);
    return (k >= Phases * Raises) ? Phases - 1 : k / Raises;
  endfunction

  virtual task drive_and_watch();
    while (!stop) begin
      ib_if_pkg::ib_retire_t [1:0] r;
      @(env.probe.cb);
      now++;
      take_words();
      r = env.probe.cb.retire;
      if (entry_due && captured == 0 && env.probe.cb.irq[0]) captured = now;
      for (int s = 0; s < 2; s++) begin
        if (r[s].valid) watch_record(r[s]);
      end
      drive_line();
    end
  endtask

  function void premise(string msg);
    premise_misses++;
    if (premise_msg == "") premise_msg = msg;
  endfunction

  // The start word (requests per phase) and the handler's clear of source 0.
  function void take_words();
    while (env.scoreboard.irq_arm_cycle.size() > 0) begin
      bit [31:0] v;
      void'(env.scoreboard.irq_arm_cycle.pop_front());
      v = env.scoreboard.irq_arm_value.pop_front();
      if (started || v != Raises) begin
        fail($sformatf("start word 0x%08x (a second one, or not %0d requests)", v, Raises));
        continue;
      end
      started = 1'b1;
      next_raise = now + longint'(Intervals[0]);
    end
    while (env.scoreboard.irq_clr_cycle.size() > 0) begin
      bit [31:0] v;
      void'(env.scoreboard.irq_clr_cycle.pop_front());
      v = env.scoreboard.irq_clr_value.pop_front();
      if (v != 0) begin
        fail($sformatf("the handler cleared source %0d", v));
        continue;
      end
      env.irq.set_irq(0, 1'b0);
      line_high = 1'b0;
      clears++;
    end
  endfunction

  function void drive_line();
    if (!started || raised >= Phases * Raises || now < next_raise) return;
    if (line_high || entry_due) begin
      premise($sformatf(
              "request %0d due at %0d while the last one is still high or not entered", raised, now
              ));
    end
    env.irq.set_irq(0, 1'b1);
    line_high = 1'b1;
    entry_due = 1'b1;
    captured = 0;
    raised++;
    if (raised < Phases * Raises) next_raise = now + longint'(Intervals[raise_phase(raised)]);
  endfunction

  function void watch_record(ib_if_pkg::ib_retire_t r);
    if (r.irq) begin
      if (r.cause == IrqCtrlCause) entry(r);
      return;
    end
    if (first_due) begin
      int latency;
      first_due = 1'b0;
      latency = int'(now - captured);
      if (latency > worst_latency) worst_latency = latency;
    end
    if (r.trap) return;
    if (!r.rvc && r.raw == MretRaw && in_handler) begin
      int cycles;
      in_handler = 1'b0;
      cycles = int'(now - entry_cycle);
      if (cycles > worst_handler) worst_handler = cycles;
    end
    if (!r.rvc && r.raw == FenceiRaw && r.pc == fencei_pc) completed();
    if (r.mem_valid && r.mem_we && {r.mem_addr[31:2], 2'b00} == LoopWord) begin
      if (r.mem_wdata != completed_total) begin
        if (store_mismatches == 0) begin
          $display("ib_tb: loop store 0x%08x after %0d completions", r.mem_wdata, completed_total);
        end
        store_mismatches++;
      end
    end
  endfunction

  // A controller entry: matched with the last raise; at the loop's fence.i, an abandoned
  // attempt, counted in the phase of the interval that the raise ended.
  function void entry(ib_if_pkg::ib_retire_t r);
    int unsigned p;
    if (!entry_due || captured == 0) begin
      entries_unmatched++;
      return;
    end
    entry_due = 1'b0;
    p = raise_phase(raised - 1);
    entries[p]++;
    in_handler = 1'b1;
    first_due = 1'b1;
    entry_cycle = now;
    if (r.pc != fencei_pc) return;
    abandon_run++;
    abandoned[p]++;
    if (abandon_run > worst_run[p]) worst_run[p] = abandon_run;
    if (cfg.verbose) begin
      $display("ib_tb: entry %0d at the fence.i, run %0d", raised - 1, abandon_run);
    end
  endfunction

  // A retirement of the loop's fence.i, in the phase of the interval it falls in.
  function void completed();
    int unsigned p;
    p = raise_phase(raised);
    completions[p]++;
    completed_total++;
    if (abandon_run + 1 > worst_attempts[p]) worst_attempts[p] = abandon_run + 1;
    if (cfg.verbose) begin
      $display("ib_tb: fence.i completed at %0d after %0d attempts", now, abandon_run + 1);
    end
    abandon_run = 0;
  endfunction

  function void check_progress();
    int unsigned total;
    total = 0;
    $display("ib_tb: fence.i progress: Sd %0d, Si %0d, h %0d; %0d requests, %0d clears", sets_d,
             sets_i, HandlerSets, raised, clears);
    if (!started) begin
      fail("the program gave no start word");
      return;
    end
    for (int p = 0; p < Phases; p++) begin
      int unsigned min_done;
      min_done = Raises / bound[p];
      min_done = (min_done > 0) ? min_done - 1 : 0;
      total += entries[p];
      $display("ib_tb: phase %0d, every %0d cycles: v %0d, bound %0d attempts; %0d entries, %0d %s",
               p, Intervals[p], visits[p], bound[p], entries[p], abandoned[p], "at the fence.i");
      $display("ib_tb: phase %0d: %0d completions (at least %0d), largest run of %s %0d (%s %0d)",
               p, completions[p], min_done, "abandoned attempts", worst_run[p], "less than",
               bound[p]);
      $display("ib_tb: phase %0d: most attempts of a completed fence.i %0d", p, worst_attempts[p]);
      if (entries[p] != Raises) begin
        fail($sformatf("phase %0d: %0d entries for %0d requests", p, entries[p], Raises));
      end
      if (worst_run[p] >= bound[p]) begin
        fail($sformatf(
             "phase %0d (every %0d cycles): %0d consecutive abandoned attempts, bound %0d %s",
             p,
             Intervals[p],
             worst_run[p],
             bound[p],
             "attempts per fence.i"
             ));
      end
      if (completions[p] < min_done) begin
        fail($sformatf(
             "phase %0d (every %0d cycles): %0d fence.i completed, at least %0d expected",
             p,
             Intervals[p],
             completions[p],
             min_done
             ));
      end
    end
    $display("ib_tb: entry latency max %0d (bound %0d), handler max %0d cycles (premise %0d)",
             worst_latency, EntryCycles, worst_handler, HandlerMaxCycles);
    if (raised != Phases * Raises)
      fail($sformatf("%0d of %0d requests raised", raised, Phases * Raises));
    if (entries_unmatched != 0) fail($sformatf("%0d entries without a request", entries_unmatched));
    if (clears != raised) fail($sformatf("%0d clears for %0d requests", clears, raised));
    if (worst_latency > int'(EntryCycles)) begin
      fail($sformatf("an entry %0d cycles after its request (bound %0d)", worst_latency, EntryCycles
           ));
    end
    if (worst_handler > int'(HandlerMaxCycles)) begin
      premise($sformatf(
              "a handler of %0d cycles (v assumes at most %0d)", worst_handler, HandlerMaxCycles));
    end
    if (store_mismatches != 0) begin
      fail($sformatf("%0d loop stores differ from the count of fence.i completed", store_mismatches
           ));
    end
    if (premise_misses != 0) fail($sformatf("premise: %s", premise_msg));
  endfunction
endclass
