// ib_test_icache: programs that run code from the Memory region (0x8000_0000) through the
// I-cache and the AXI4 instruction master, with every retirement checked by the reference
// model (dv/tests/cases/icache_*.S).
//
// The instruction master's memory agent answers with random latency (+imem_lat=<min>:<max>,
// default 1:20), random ARREADY and RVALID (+imem_ready=<pct>, default 70) and reorders
// bursts of different IDs (+icache_trace prints every AR and R handshake of the instruction
// master; latencies past the timeout unit's limit, 1024 cycles after reset, end the refill with
// an error). The program drives the rest through the mailbox of
// dv/tests/cases/ecc_mailbox.h (operations in dv/tests/cases/icache_mailbox.h):
//   AXI_INJECT  ARG0 base, ARG1 bytes, ARG2 [1:0] kind (0 SLVERR, 1 DECERR, 2 missing
//               response), [15:8] count: the next count read bursts (0: every one) that touch
//               the window answer the error on every beat, or (kind 2) answer only 4 x [31:16]
//               cycles after their AR handshake, where [31:16] is the timeout unit's limit
//               AXI_TMO_I that the program set: the response is missing past the timeout and
//               comes late, so that the quarantine of its ID ends. The next NMI entry after
//               such a burst must reach its handler's first instruction within the limit + 16
//               cycles of the burst's AR handshake at the pins (doc/fault.rst, "AXI timeout
//               unit", rule 10); with kinds 0 and 1, [31:16] other than 0 is a fixed latency of
//               the bursts that take the error; RESULT 0
//   OVERLAP     RESULT = invalidations of the whole I-cache (fence.i) accepted while a refill
//               burst was open, since the start
//   NMI_TIME    RESULT = cycles from that AR handshake + limit to the retirement of the NMI
//               handler's first instruction, of the last NMI measured (0xFFFF_FFFF: none)
//   AXI_CLEAR   removes every window; RESULT the bursts answered with an injected error so far
//   AXI_REMOVE  ARG0 base: removes the windows that start at ARG0; RESULT as AXI_CLEAR
//   POISON      ARG0 base, ARG1 bytes, ARG2 [0]: marks (1) or clears (0) the words of the
//               window in the reference model as faulting when fetched (ib_model_poison); a
//               program marks the words whose fetch it expects to fault before it runs them
//               and clears them after the trap
//   LATENCY     ARG0 min, ARG1 max, ARG2 ready percentage of the memory agent
//   EVENTS      RESULT = I-cache parity events, corrected [7:0] and uncorrected [15:8], and
//               the instruction master's AXI read error events [23:16], counted by the test bench since
//               the last EVENTS
// Measurements (+bench=<metric>): icache_hit_fetch_ipc (retire IPC of the program's window),
// icache_miss_first_instr_cycles (inside the window: from the I-cache request that misses to
// the first instruction of that line taken by decode, the largest over the window's demand
// misses), iaxi_timeout_nmi_cycles (the worst figure of NMI_TIME over the run: cycles beyond
// the limit, against the specification's 16), branch_taken_predicted_bubbles and
// branch_mispredict_cycles (ib_test_prog).
// Predictor checks (programs with symbols pred_taken_*, pred_decode_* and pred_dir_*,
// predictor_checks).
// Covergroups: cg_outcome (request outcome: hit, miss, hit in a prefetched line), cg_refill
// (refill burst kind and first beat: the beat order of the WRAP burst), cg_parity (events of
// the data and of the tag array, corrected and uncorrected), cg_overlap (a kill, i.e. a
// redirect, and an I-cache invalidation, i.e. fence.i, while a refill is outstanding).
class ib_test_icache extends ib_test_prog;
  localparam bit [31:0] MbBase = 32'h4000_0E00;
  localparam bit [31:0] MbCmd = MbBase + 32'h00;
  localparam bit [31:0] MbArg0 = MbBase + 32'h04;
  localparam bit [31:0] MbArg1 = MbBase + 32'h08;
  localparam bit [31:0] MbArg2 = MbBase + 32'h0C;
  localparam bit [31:0] MbAck = MbBase + 32'h10;
  localparam bit [31:0] MbResult = MbBase + 32'h14;
  localparam bit [7:0] OpAxiInject = 8'd32;
  localparam bit [7:0] OpAxiClear = 8'd33;
  localparam bit [7:0] OpPoison = 8'd34;
  localparam bit [7:0] OpLatency = 8'd35;
  localparam bit [7:0] OpEvents = 8'd36;
  localparam bit [7:0] OpAxiRemove = 8'd37;
  localparam bit [7:0] OpNmiTime = 8'd38;
  localparam bit [7:0] OpOverlap = 8'd39;
  localparam int unsigned LateFactor = 4;
  localparam int unsigned TmoNmiBound = 16;
  localparam bit [31:0] NmiCause = 32'h8000_0000;
  localparam int unsigned LineBytes = 32;
  localparam bit [3:0] SrcIcache = 4'd7;
  localparam bit [3:0] SrcAxiRead = 4'd15;
  localparam bit [1:0] BurstIncr = 2'b01;
  localparam bit [1:0] BurstWrap = 2'b10;

  typedef enum int {
    OutHit,
    OutMiss,
    OutPrefetchHit
  } outcome_e;

  // Coverage sample values
  outcome_e    cv_outcome;
  bit [1:0]    cv_burst;
  int unsigned cv_first_beat;
  bit          cv_tag_array;
  bit          cv_corrected;

  covergroup cg_outcome;
    cp_outcome: coverpoint cv_outcome {
      bins hit = {OutHit}; bins miss = {OutMiss}; bins prefetch_hit = {OutPrefetchHit};
    }
  endgroup

  covergroup cg_refill;
    cp_burst: coverpoint cv_burst {
      bins demand_wrap = {BurstWrap}; bins prefetch_incr = {BurstIncr};
    }
    cp_first_beat: coverpoint cv_first_beat {bins beat[] = {[0 : 7]};}
  endgroup

  covergroup cg_parity;
    cp_array: coverpoint cv_tag_array {bins data = {1'b0}; bins tag = {1'b1};}
    cp_class: coverpoint cv_corrected {bins uncorrected = {1'b0}; bins corrected = {1'b1};}
    x_array_class: cross cp_array, cp_class;
  endgroup

  covergroup cg_overlap;
    cp_redirect_during_refill: coverpoint redirect_in_refill {bins seen = {1'b1};}
    cp_fencei_during_refill: coverpoint fencei_in_refill {bins seen = {1'b1};}
  endgroup

  bit              redirect_in_refill;
  bit              trace_axi;          // +icache_trace: every AR and R handshake printed
  bit              fencei_in_refill;
  bit [31:0]       last_cmd;
  int unsigned     ops_done;
  bit              stop_threads;
  // Counts of the run
  int unsigned     n_corr;
  int unsigned     n_unc;
  int unsigned     n_axi_err;
  int unsigned     n_tmo_events;
  int unsigned     ev_corr;
  int unsigned     ev_unc;
  int unsigned     ev_axi;
  longint unsigned n_req;
  longint unsigned n_miss;
  longint unsigned n_prefetch_hit;
  longint unsigned n_wrap;
  longint unsigned n_incr;
  longint unsigned n_redirect_refill;
  longint unsigned n_fencei_refill;
  longint unsigned n_tag_inj;
  longint unsigned n_data_inj;
  bit              last_inj_tag;
  // NMI of an instruction-master timeout: the limit of the armed missing response, the AR
  // handshake cycle (the agent's count) of the burst that took it, the last measured figure
  int unsigned     tmo_limit;
  bit              tmo_armed;
  longint unsigned tmo_injected;
  bit              tmo_wait_handler;
  int              tmo_nmi_beyond;
  int              tmo_nmi_worst;
  int unsigned     tmo_nmi_samples;
  // Outstanding bursts of the instruction master: line address by ARID, and whether the
  // burst is a prefetch (INCR); lines read by a prefetch that no fetch has used yet
  bit [31:0]       open_line[int];
  bit              open_incr[int];
  bit              prefetched[bit [31:0]];
  // Miss measurement: the request of each line that missed, and the worst and sampled counts
  longint unsigned pending_miss_cycle[bit [31:0]];
  longint unsigned last_req_cycle[bit [31:0]];
  longint unsigned pending_ar_cycle[bit [31:0]];
  int              miss_worst_req_to_ar;
  int              miss_worst;
  int unsigned     miss_samples;
  int              miss_best;

  function new(ib_env env);
    string text;
    int unsigned lo;
    int unsigned hi;
    super.new(env);
    cg_outcome = new();
    cg_refill = new();
    cg_parity = new();
    cg_overlap = new();
    redirect_in_refill = 1'b0;
    fencei_in_refill = 1'b0;
    last_cmd = '0;
    ops_done = 0;
    stop_threads = 1'b0;
    n_corr = 0;
    n_unc = 0;
    n_axi_err = 0;
    n_tmo_events = 0;
    ev_corr = 0;
    ev_unc = 0;
    ev_axi = 0;
    n_req = 0;
    n_miss = 0;
    n_prefetch_hit = 0;
    n_wrap = 0;
    n_incr = 0;
    n_redirect_refill = 0;
    n_fencei_refill = 0;
    n_tag_inj = 0;
    n_data_inj = 0;
    last_inj_tag = 1'b0;
    tmo_limit = 0;
    tmo_armed = 1'b0;
    tmo_injected = 0;
    tmo_wait_handler = 1'b0;
    tmo_nmi_beyond = -1;
    tmo_nmi_worst = -1;
    tmo_nmi_samples = 0;
    miss_worst = -1;
    miss_best = -1;
    miss_samples = 0;
    miss_worst_req_to_ar = 0;
    if ($value$plusargs("imem_lat=%s", text)) begin
      if ($sscanf(text, "%d:%d", lo, hi) == 2 && lo <= hi) begin
        env.imem.min_latency = lo;
        env.imem.max_latency = hi;
      end else begin
        fail($sformatf("+imem_lat=%s: <min>:<max> expected", text));
      end
    end
    if ($value$plusargs("imem_ready=%d", lo)) env.imem.ready_pct = lo;
    trace_axi = $test$plusargs("icache_trace");
  endfunction

  virtual task run();
    bit ok;
    start_program(ok);
    if (ok) begin
      fork
        mailbox_thread();
        monitor_thread();
        tmo_nmi_thread();
      join_none
      wait_end();
      stop_threads = 1'b1;
    end
    memory_check();
    check_end();
    // A program with code or data in Memory that never reached the instruction master did not
    // test the I-cache.
    if (ok && !failed && env.image.mem.num() != 0 && env.imem.requests == 0) begin
      fail("no fetch reached the instruction master");
    end
    if (ok && !failed) predictor_checks();
    if (cfg.bench != "") bench_report();
    icache_report();
    report();
  endtask

  // The NMI of an armed missing response (AXI_INJECT kind 2): from the AR handshake of the
  // burst that took it plus the limit to the retirement of the handler's first instruction.
  task tmo_nmi_thread();
    longint unsigned accepted;
    bit              have_burst;
    have_burst = 1'b0;
    accepted = 0;
    forever begin
      ib_if_pkg::ib_retire_t [1:0] r;
      @(env.probe.cb);
      if (stop_threads) break;
      if (tmo_armed && env.imem.injected != tmo_injected) begin
        accepted = env.imem.last_inj_cycle;
        have_burst = 1'b1;
        tmo_armed = 1'b0;
      end
      r = env.probe.cb.retire;
      for (int s = 0; s < 2; s++) begin
        if (!r[s].valid) continue;
        if (r[s].irq && r[s].cause == NmiCause && have_burst) begin
          tmo_wait_handler = 1'b1;
        end else if (!r[s].irq && tmo_wait_handler) begin
          tmo_wait_handler = 1'b0;
          have_burst = 1'b0;
          tmo_nmi_beyond = int'(env.imem.cycle) - int'(accepted) - int'(tmo_limit);
          tmo_nmi_samples++;
          if (tmo_nmi_beyond > tmo_nmi_worst) tmo_nmi_worst = tmo_nmi_beyond;
          $display("ib_tb: NMI of the instruction-master timeout: %0d cycles beyond the limit %0d",
                   tmo_nmi_beyond, tmo_limit);
          if (tmo_nmi_beyond > int'(TmoNmiBound)) begin
            fail($sformatf(
                 "NMI of an instruction-master timeout %0d cycles beyond the limit %0d",
                 tmo_nmi_beyond,
                 tmo_limit
                 ));
          end
        end
      end
    end
  endtask

  function bit [31:0] mb_read(bit [31:0] addr);
    return env.periph.regs.exists(addr) ? env.periph.regs[addr] : 32'h0;
  endfunction

  task mailbox_thread();
    while (!stop_threads) begin
      bit [31:0] cmd;
      bit [31:0] result;
      @(env.ctrl.cb);
      cmd = mb_read(MbCmd);
      if (cmd != last_cmd && cmd != 0) begin
        last_cmd = cmd;
        operation(cmd[7:0], mb_read(MbArg0), mb_read(MbArg1), mb_read(MbArg2), result);
        ops_done++;
        $display("[%0t] icache: cycle %0d: operation %0d (0x%08x, 0x%08x, 0x%08x): result 0x%0x",
                 $time, env.cycle(), cmd[7:0], mb_read(MbArg0), mb_read(MbArg1), mb_read(MbArg2),
                 result);
        env.periph.regs[MbResult] = result;
        env.periph.regs[MbAck] = {8'h00, cmd[31:8]};
      end
    end
  endtask

  function void operation(bit [7:0] op, bit [31:0] arg0, bit [31:0] arg1, bit [31:0] arg2,
                          output bit [31:0] result);
    result = 0;
    case (op)
      OpAxiInject: begin
        int unsigned kind;
        kind = arg2[1:0] == 0 ? env.imem.InjSlvErr :
            arg2[1:0] == 1 ? env.imem.InjDecErr : env.imem.InjLate;
        env.imem.inject(arg0, arg1, kind, 32'(arg2[15:8]),
                        (kind == env.imem.InjLate ? LateFactor : 1) * 32'(arg2[31:16]));
        if (kind == env.imem.InjLate) begin
          tmo_limit = 32'(arg2[31:16]);
          tmo_armed = 1'b1;
          tmo_injected = env.imem.injected;
        end
      end
      OpOverlap: result = 32'(n_fencei_refill);
      OpNmiTime: result = tmo_nmi_samples == 0 ? 32'hffff_ffff : 32'(tmo_nmi_beyond);
      OpAxiClear: begin
        env.imem.clear_injections();
        result = 32'(env.imem.injected);
      end
      OpAxiRemove: begin
        env.imem.remove_injections_at(arg0);
        result = 32'(env.imem.injected);
      end
      OpPoison: begin
        for (bit [31:0] a = {arg0[31:2], 2'b00}; a < arg0 + arg1; a += 4) begin
          ib_model_poison(a, arg2[0]);
        end
      end
      OpLatency: begin
        if (arg0 > arg1 || arg2 > 100) begin
          fail($sformatf("LATENCY %0d..%0d, ready %0d%%: not a valid setting", arg0, arg1, arg2));
          result = 1;
        end else begin
          env.imem.min_latency = arg0;
          env.imem.max_latency = arg1;
          env.imem.ready_pct = arg2;
        end
      end
      OpEvents: begin
        result = {8'h00, 8'(ev_axi), 8'(ev_unc), 8'(ev_corr)};
        ev_corr = 0;
        ev_unc = 0;
        ev_axi = 0;
      end
      default: begin
        fail($sformatf("unknown mailbox operation %0d", op));
        result = 1;
      end
    endcase
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Monitor of the I-cache's ports: outcome of every request, refills, events, coverage, the
  // miss measurement
  // ---------------------------------------------------------------------------------------------
  function bit [31:0] line_of(bit [31:0] addr);
    return addr & ~(LineBytes - 1);
  endfunction

  function bit line_open(bit [31:0] line);
    foreach (open_line[id]) if (open_line[id] == line) return 1'b1;
    return 1'b0;
  endfunction

  task monitor_thread();
    bit        req_fired;
    bit [31:0] req_line;
    bit [31:0] ar_addr;
    bit        ar_fired;
    forever begin
      @(env.probe.cb);
      if (stop_threads) break;
      if (!env.probe.cb.core_rst_n) begin
        open_line.delete();
        open_incr.delete();
        continue;
      end
      // Requests and their outcome: a request of a line with no burst open and none issued in
      // this cycle hits; one whose line a prefetch holds (open or complete and unused) is a
      // prefetch hit; a request followed by a demand burst of its line is a miss (counted at
      // the AR).
      req_fired = env.probe.cb.ic_req_valid && env.probe.cb.ic_req_ready;
      req_line = line_of(env.probe.cb.ic_req_addr);
      ar_fired = env.imem.vif.mon_cb.arvalid && env.imem.vif.mon_cb.arready;
      ar_addr = env.imem.vif.mon_cb.araddr;
      if (req_fired && (cfg.in_itcm(req_line) == 1'b0)) begin
        n_req++;
        last_req_cycle[req_line] = env.cycle();
        if (prefetched.exists(req_line)) begin
          prefetched.delete(req_line);
          n_prefetch_hit++;
          cv_outcome = OutPrefetchHit;
          cg_outcome.sample();
        end else if (!line_open(req_line)) begin
          cv_outcome = OutHit;
          cg_outcome.sample();
        end
      end
      sample_axi(ar_fired, ar_addr);
      if (env.probe.cb.ic_kill && open_line.num() != 0) begin
        n_redirect_refill++;
        redirect_in_refill = 1'b1;
        cg_overlap.sample();
        redirect_in_refill = 1'b0;
      end
      if (env.probe.cb.ic_maint_valid && env.probe.cb.ic_maint_ready && open_line.num() != 0) begin
        n_fencei_refill++;
        fencei_in_refill = 1'b1;
        cg_overlap.sample();
        fencei_in_refill = 1'b0;
      end
      if (env.probe.cb.ic_maint_valid && env.probe.cb.ic_maint_ready) prefetched.delete();
      if (env.probe.cb.ic_inject_tag_done) begin
        n_tag_inj++;
        last_inj_tag = 1'b1;
      end
      if (env.probe.cb.ic_inject_data_done) begin
        n_data_inj++;
        last_inj_tag = 1'b0;
      end
      sample_events();
      sample_decode();
    end
  endtask

  function void sample_axi(bit ar_fired, bit [31:0] ar_addr);
    bit r_fired;
    int id;
    if (ar_fired && trace_axi) begin
      $display("[%0t] icache: cycle %0d: AR id %0d addr 0x%08x burst %0d", $time, env.cycle(),
               env.imem.vif.mon_cb.arid, ar_addr, env.imem.vif.mon_cb.arburst);
    end
    if (env.imem.vif.mon_cb.rvalid && env.imem.vif.mon_cb.rready && trace_axi) begin
      $display("[%0t] icache: cycle %0d: R id %0d data 0x%016x resp %0d last %0d", $time,
               env.cycle(), env.imem.vif.mon_cb.rid, env.imem.vif.mon_cb.rdata,
               env.imem.vif.mon_cb.rresp, env.imem.vif.mon_cb.rlast);
    end
    if (env.probe.cb.ic_maint_valid && env.probe.cb.ic_maint_ready && trace_axi) begin
      $display("[%0t] icache: cycle %0d: invalidation accepted", $time, env.cycle());
    end
    if (ar_fired) begin
      bit [31:0] line;
      line = line_of(ar_addr);
      id = int'(env.imem.vif.mon_cb.arid);
      open_line[id] = line;
      open_incr[id] = env.imem.vif.mon_cb.arburst == BurstIncr;
      cv_burst = env.imem.vif.mon_cb.arburst;
      cv_first_beat = (ar_addr - line) / cfg.axi_data_bytes;
      cg_refill.sample();
      if (env.imem.vif.mon_cb.arburst == BurstWrap) begin
        n_wrap++;
        n_miss++;
        cv_outcome = OutMiss;
        cg_outcome.sample();
        if (env.scoreboard.win_start_cycle != 0 && last_req_cycle.exists(line)) begin
          pending_miss_cycle[line] = last_req_cycle[line];
          pending_ar_cycle[line] = env.cycle();
        end
      end else begin
        n_incr++;
        prefetched[line] = 1'b1;
      end
    end
    r_fired = env.imem.vif.mon_cb.rvalid && env.imem.vif.mon_cb.rready;
    if (r_fired && env.imem.vif.mon_cb.rlast) begin
      id = int'(env.imem.vif.mon_cb.rid);
      if (open_line.exists(id)) begin
        if (env.imem.vif.mon_cb.rresp != 2'b00) prefetched.delete(open_line[id]);
        open_line.delete(id);
        open_incr.delete(id);
      end
    end
  endfunction

  function void sample_events();
    ib_if_pkg::ib_err_event_t ev;
    ev = env.probe.cb.icache_err_event;
    if ((ev.corrected || ev.uncorrected) && ev.src == ib_if_pkg::ib_err_src_e'(SrcAxiRead)) begin
      n_axi_err++;
      ev_axi++;
    end else if (ev.corrected || ev.uncorrected) begin
      if (ev.src != ib_if_pkg::ib_err_src_e'(SrcIcache)) begin
        fail($sformatf("I-cache event with source %0d at 0x%08x", ev.src, ev.addr));
      end
      if (ev.corrected) begin
        n_corr++;
        ev_corr++;
      end else begin
        n_unc++;
        ev_unc++;
      end
      // A tag event carries the line address, a data event the word address: an event is
      // counted for the array of the injection that acted last before it.
      cv_tag_array = last_inj_tag;
      cv_corrected = ev.corrected;
      cg_parity.sample();
    end
    if (ev.fatal) fail($sformatf("fatal I-cache event at 0x%08x", ev.addr));
    // AXI read errors of refills are logged by the instruction master's timeout unit
    // (doc/fault.rst), timeouts as ERR_SRC_AXI_TIMEOUT.
    ev = env.probe.cb.iaxi_err_event;
    if ((ev.corrected || ev.uncorrected) && ev.src == ib_if_pkg::ib_err_src_e'(SrcAxiRead)) begin
      n_axi_err++;
      ev_axi++;
    end else if (ev.corrected || ev.uncorrected || ev.fatal) begin
      n_tmo_events++;
    end
  endfunction

  // The first instruction of a line that missed, taken by decode, closes its measurement.
  function void sample_decode();
    bit [31:0] line;
    if (!env.probe.cb.fe_valid0) return;
    line = line_of(env.probe.cb.fe_pc0);
    if (pending_miss_cycle.exists(line)) begin
      int cycles;
      cycles = int'(env.cycle() - pending_miss_cycle[line]);
      if (env.scoreboard.win_stop_cycle == 0 || env.cycle() <= env.scoreboard.win_stop_cycle) begin
        miss_samples++;
        if (cycles > miss_worst) begin
          miss_worst = cycles;
          miss_worst_req_to_ar = int'(pending_ar_cycle[line] - pending_miss_cycle[line]);
        end
        if (miss_best < 0 || cycles < miss_best) miss_best = cycles;
      end
      pending_miss_cycle.delete(line);
      pending_ar_cycle.delete(line);
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Report
  // ---------------------------------------------------------------------------------------------
  virtual function void bench_report();
    ib_bench_stats stats;
    stats = new(env.scoreboard);
    case (cfg.bench)
      "icache_hit_fetch_ipc": report_ipc(stats, "icache_hit_fetch_ipc", 1.9);
      "icache_miss_first_instr_cycles": begin
        if (failed || miss_samples == 0) begin
          ib_bench_stats::metric_line("icache_miss_first_instr_cycles", "not measured",
                                      "none stated", 1'b0);
          fail("icache_miss_first_instr_cycles: no demand miss measured in the window");
        end else begin
          $display("ib_tb: %0d demand misses measured, fewest cycles %0d", miss_samples,
                   miss_best);
          $display("ib_tb: the slowest: %0d cycles from the request to the AR handshake",
                   miss_worst_req_to_ar);
          ib_bench_stats::metric_line("icache_miss_first_instr_cycles", $sformatf(
                                      "%0d", miss_worst), "none stated", 1'b1);
        end
      end
      "branch_taken_predicted_bubbles_icache": report_taken_named(stats, cfg.bench);
      "branch_mispredict_cycles": report_mispredict_worst(stats);
      // Measured by the NMI thread alone, so a run that failed later still measured it.
      "iaxi_timeout_nmi_cycles": begin
        string target;
        target = $sformatf("<= %0d", TmoNmiBound);
        if (tmo_nmi_samples == 0) begin
          ib_bench_stats::metric_line(cfg.bench, "not measured", target, 1'b0);
          fail("iaxi_timeout_nmi_cycles: no NMI of an instruction-master timeout measured");
        end else begin
          ib_bench_stats::metric_line(cfg.bench, $sformatf(
                                      "%0d (worst of %0d)", tmo_nmi_worst, tmo_nmi_samples),
                                      target, tmo_nmi_worst <= int'(TmoNmiBound));
        end
      end
      default: super.bench_report();
    endcase
  endfunction

  // Predictor checks of the window, after warm-up (ib_bench_stats::Warmup instances of each
  // branch): a branch at a symbol pred_taken_* is predicted taken every time (at most one
  // bubble); a direct jump at pred_decode_* that misses the BTB is redirected from decode
  // every time (at most DecodeRedirectBubbles, doc/frontend.rst, "Decode redirect"); a branch
  // at pred_dir_* mispredicts (a gap of at least two cycles more than its smallest) in at most
  // 5 % of its instances. Programs without such symbols check nothing.
  localparam int unsigned DirMissPctMax = 5;
  localparam int DecodeRedirectBubbles = 3;
  function void predictor_checks();
    ib_bench_stats stats;
    bit [31:0] pc;
    int unsigned n;
    stats = new(env.scoreboard);
    if (!taken_checks(stats, "pred_taken_", 1, "was not predicted")) begin
      return;
    end
    if (!taken_checks(stats, "pred_decode_", DecodeRedirectBubbles, "was not redirected")) begin
      return;
    end
    n = 0;
    while (ib_model_symbol_prefix(
      "pred_dir_", n, pc
    ) != 0) begin
      int unsigned samples;
      int unsigned misses;
      n++;
      dir_mispredicts(pc, samples, misses);
      $display("ib_tb: predictor: branch at 0x%08x: %0d instances, %0d mispredicted", pc, samples,
               misses);
      if (samples == 0) fail($sformatf("predictor check: no instance of the branch at 0x%08x", pc));
      else if (misses * 100 > samples * DirMissPctMax) begin
        fail($sformatf(
             "predictor: the branch at 0x%08x mispredicted %0d of %0d times", pc, misses, samples));
      end
    end
  endfunction

  // The taken-transfer checks of every symbol with the prefix: at most max_bubbles each. False
  // when the window cannot be measured.
  function bit taken_checks(ib_bench_stats stats, string prefix, int max_bubbles, string what);
    bit [31:0] pc;
    int unsigned n;
    n = 0;
    while (ib_model_symbol_prefix(
      prefix, n, pc
    ) != 0) begin
      int bubbles;
      int unsigned samples;
      n++;
      if (!stats.window_ok()) begin
        fail($sformatf("predictor check: %s", stats.note));
        return 1'b0;
      end
      bubbles = stats.taken_bubbles(pc, samples);
      $display("ib_tb: predictor: %s transfer at 0x%08x: %0d instances, %0d bubbles at worst",
               prefix, pc, samples, bubbles);
      if (bubbles < 0) fail($sformatf("predictor check at 0x%08x: %s", pc, stats.note));
      else if (bubbles > max_bubbles) begin
        fail($sformatf("predictor: the transfer at 0x%08x %s (%0d bubbles)", pc, what, bubbles));
      end
    end
    return 1'b1;
  endfunction

  // Instances of the branch at pc after warm-up and those whose gap to the next retirement is
  // at least two cycles more than the smallest gap of the branch.
  function void dir_mispredicts(bit [31:0] pc, output int unsigned samples,
                                output int unsigned misses);
    longint unsigned gaps[$];
    longint unsigned g0;
    int unsigned seen;
    seen = 0;
    for (int unsigned i = 0; i + 1 < env.scoreboard.win_pc.size(); i++) begin
      if (env.scoreboard.win_pc[i] != pc) continue;
      seen++;
      if (seen <= ib_bench_stats::Warmup) continue;
      gaps.push_back(env.scoreboard.win_cycle[i+1] - env.scoreboard.win_cycle[i]);
    end
    samples = gaps.size();
    misses = 0;
    g0 = 0;
    foreach (gaps[i]) if (g0 == 0 || gaps[i] < g0) g0 = gaps[i];
    foreach (gaps[i]) if (gaps[i] >= g0 + 2) misses++;
  endfunction

  // The taken-branch bubbles of the branch at +bench_pc, under the metric's own name.
  function void report_taken_named(ib_bench_stats stats, string metric);
    int bubbles;
    int unsigned samples;
    if (failed || !stats.window_ok()) begin
      not_measured(metric, "<= 1", failed ? "the program failed" : stats.note);
      return;
    end
    bubbles = stats.taken_bubbles(cfg.bench_pc, samples);
    if (bubbles < 0) begin
      not_measured(metric, "<= 1", stats.note);
      return;
    end
    $display("ib_tb: taken branch at 0x%08x: %0d instances measured", cfg.bench_pc, samples);
    ib_bench_stats::metric_line(metric, $sformatf("%0d", bubbles), "<= 1", bubbles <= 1);
  endfunction

  // The mispredict penalty of every branch site bench_mp_<k> (program symbols), the worst one
  // reported; every site must be measured.
  function void report_mispredict_worst(ib_bench_stats stats);
    int worst;
    int unsigned sites;
    bit [31:0] pc;
    worst = -1;
    sites = 0;
    if (failed || !stats.window_ok()) begin
      not_measured("branch_mispredict_cycles", "<= 4", failed ? "the program failed" : stats.note);
      return;
    end
    while (ib_model_symbol_prefix(
      "bench_mp_", sites, pc
    ) != 0) begin
      int cycles;
      int unsigned samples;
      int unsigned mispredicts;
      cycles = stats.mispredict_cycles(pc, samples, mispredicts);
      if (cycles < 0) begin
        not_measured("branch_mispredict_cycles", "<= 4", $sformatf(
                     "branch at 0x%08x: %s", pc, stats.note));
        return;
      end
      $display("ib_tb: branch site %0d at 0x%08x: %0d instances, %0d mispredicted, %0d cycles",
               sites, pc, samples, mispredicts, cycles);
      if (cycles > worst) worst = cycles;
      sites++;
    end
    if (sites == 0) begin
      super.bench_report();
      return;
    end
    ib_bench_stats::metric_line("branch_mispredict_cycles", $sformatf("%0d", worst), "<= 4",
                                worst <= 4);
  endfunction

  function void icache_report();
    $display("ib_tb: icache: %0d requests outside ITCM, %0d hits in a prefetched line", n_req,
             n_prefetch_hit);
    $display("ib_tb: icache: %0d demand bursts, %0d prefetch bursts, %0d with an injected error",
             n_wrap, n_incr, env.imem.injected);
    $display("ib_tb: icache: parity events: %0d corrected, %0d uncorrected", n_corr, n_unc);
    $display("ib_tb: icache: AXI read error events: %0d, timeout-unit events: %0d", n_axi_err,
             n_tmo_events);
    $display("ib_tb: icache: during a refill: %0d kills, %0d invalidations; %0d mailbox operations",
             n_redirect_refill, n_fencei_refill, ops_done);
  endfunction
endclass
