// ib_test_dma: a program runs while the host writes and reads DTCM continuously through the AXI
// slave port (random INCR and WRAP bursts, IDs, strobes, narrow beats, back-pressure, and a few
// bursts that must answer DECERR or SLVERR) into the DMA window, which the model treats as
// volatile. Once the core runs, the host writes a pattern to the first 64 bytes of the window
// and then, after its write response, a flag word at offset 0x40; dv/tests/cases/dma_poll.S
// polls the flag and checks the pattern. With +bench=dma the host first writes full-rate
// 16-beat bursts with the core held (beats per cycle), then keeps full-rate DMA running while
// the program runs (+dma_partial_pct=N: N % of its beats with some strobes clear, which the TCM
// writes by read-modify-write), and the longest wait of a core DTCM access is reported; the
// measurement fails unless some core accesses met DMA on their bank. With +dma_one_bank the
// host writes single 32-bit beats into DTCM bank 0 at full rate (+dma_partial_pct=N as above)
// while the program (dtcm_drain_force) loads and stores there; with +dma_drain_checks the
// run then fails unless the store buffer's drain was forced, a forced drain was refused and
// kept its port (locked), and the DTCM arbiter gave the core port priority after lost cycles
// (a claim of its bank after a refusal, or the starved count; ib_cov_dtcm), so that the
// bounds of ib_probe_if were checked where they are hardest to keep. With
// +dma_amo the host writes FixedData at full rate into the one word at offset NoiseOffset of
// the window, where the program (amo_dma) runs AMOs; the program checks that each AMO finds
// FixedData or the word its previous AMO wrote.
class ib_test_dma extends ib_test_base;
  localparam int unsigned PatternWords = 16;
  localparam bit [31:0] PatternFirst = 32'h600D_0000;
  localparam bit [31:0] PatternStep = 32'h0000_0101;
  localparam bit [31:0] FlagOffset = 32'h40;
  localparam bit [31:0] FlagValue = 32'hF1A6_0001;
  localparam bit [31:0] NoiseOffset = 32'h80;
  localparam longint unsigned IdleBeats = 1024;
  localparam bit [31:0] FixedData = 32'hD0D0_0D0D;  // amo_dma.S: DMA_DATA

  int unsigned flag_delay;
  bit          bench;
  int unsigned partial_pct;
  bit          one_bank;
  bit          amo;
  bit          drain_checks;

  function new(ib_env env);
    super.new(env);
    flag_delay = 300;
    bench = 1'b0;
    partial_pct = 0;
    void'($value$plusargs("dma_partial_pct=%d", partial_pct));
    one_bank = $test$plusargs("dma_one_bank");
    amo = $test$plusargs("dma_amo");
    drain_checks = $test$plusargs("dma_drain_checks");
  endfunction

  virtual task run();
    bit ok;
    bench = (cfg.bench == "dma");
    env.reset_dut(8);
    env.load_program(ok);
    if (!ok) begin
      fail($sformatf("program load: %s", env.load_error));
      report();
      return;
    end
    ib_model_add_volatile(cfg.dma_base, cfg.dma_bytes);
    if (bench) measure_idle_rate();
    env.host.dma_base = cfg.dma_base + NoiseOffset;
    env.host.dma_bytes = cfg.dma_bytes - NoiseOffset;
    env.host.full_rate = bench || one_bank || amo;
    env.host.dma_outstanding = (bench || one_bank || amo) ? 8 : 4;
    env.host.dma_error_pct = (bench || one_bank || amo) ? 0 : 3;
    env.host.dma_partial_pct = (bench || one_bank) ? partial_pct : 0;
    env.host.dma_one_bank = one_bank;
    env.host.dma_fixed_addr = amo ? cfg.dma_base + NoiseOffset : '0;
    env.host.dma_fixed_data = FixedData;
    env.host.dma_on = 1'b1;
    env.dtcm_mon.enabled = 1'b1;
    env.start_core();
    fork
      post_flag();
    join_none
    wait_end();
    env.host.dma_on = 1'b0;
    env.dtcm_mon.enabled = 1'b0;
    drain();
    memory_check();
    check_end();
    dma_report();
    report();
  endtask

  task post_flag();
    ib_axi_txn pattern;
    ib_axi_txn flag;
    int unsigned words_per_beat;
    repeat (flag_delay) @(env.ctrl.cb);
    words_per_beat = cfg.axi_data_bytes / 4;
    pattern = new(cfg.axi_data_bytes);
    pattern.write = 1'b1;
    pattern.id = 4'($urandom);
    pattern.addr = cfg.dma_base;
    pattern.len = 8'(PatternWords / words_per_beat - 1);
    for (int unsigned n = 0; n < PatternWords / words_per_beat; n++) begin
      bit [63:0] beat;
      beat = '0;
      for (int unsigned w = 0; w < words_per_beat; w++) begin
        beat[32*w+:32] = PatternFirst + PatternStep * (n * words_per_beat + w);
      end
      pattern.data.push_back(beat);
      pattern.strb.push_back(8'((1 << cfg.axi_data_bytes) - 1));
    end
    pattern.notify_model = 1'b1;
    env.host.queue(pattern);
    env.host.wait_done(pattern);
    flag = new(cfg.axi_data_bytes);
    flag.write = 1'b1;
    flag.id = 4'($urandom);
    flag.addr = cfg.dma_base + FlagOffset;
    flag.len = 8'd0;
    flag.data.push_back({32'h0, FlagValue});
    flag.strb.push_back(8'h0f);
    flag.notify_model = 1'b1;
    env.host.queue(flag);
    env.host.wait_done(flag);
  endtask

  // Full-rate writes with the core held: W beats per cycle from the first address handshake
  // to the last data handshake.
  task measure_idle_rate();
    longint unsigned limit;
    env.host.dma_base = cfg.dma_base;
    env.host.dma_bytes = cfg.dma_bytes;
    env.host.full_rate = 1'b1;
    env.host.dma_outstanding = 8;
    env.host.meas_beats = 0;
    env.host.meas_started = 1'b0;
    env.host.meas_on = 1'b1;
    env.host.dma_on = 1'b1;
    limit = env.cycle() + 100 * IdleBeats;
    while (env.host.meas_beats < IdleBeats && env.cycle() < limit) @(env.ctrl.cb);
    env.host.dma_on = 1'b0;
    drain();
    env.host.meas_on = 1'b0;
    env.host.full_rate = 1'b0;
    if (env.host.meas_beats < IdleBeats) begin
      ib_bench_stats::metric_line("dma_write_beats_per_cycle", "not measured", ">= 0.9", 1'b0);
      fail($sformatf("DMA throughput: %0d of %0d beats accepted", env.host.meas_beats, IdleBeats));
    end else begin
      real rate;
      rate = real'(env.host.meas_beats) /
          real'(env.host.meas_last_cycle - env.host.meas_first_cycle + 1);
      $display("ib_tb: DMA with the core held: %0d beats in %0d cycles", env.host.meas_beats,
               env.host.meas_last_cycle - env.host.meas_first_cycle + 1);
      ib_bench_stats::metric_line("dma_write_beats_per_cycle", $sformatf("%0.3f", rate), ">= 0.9",
                                  rate >= 0.9);
    end
  endtask

  task drain();
    longint unsigned limit;
    limit = env.cycle() + 20000;
    while (!env.host.idle() && env.cycle() < limit) @(env.ctrl.cb);
    if (!env.host.idle()) fail("DMA bursts still outstanding 20000 cycles after the last one");
  endtask

  function void dma_report();
    $display("ib_tb: DMA: %0d writes, %0d reads; core DTCM accesses %0d, %0d waited, %s %0d",
             env.host.writes_done, env.host.reads_done, env.dtcm_mon.accesses,
             env.dtcm_mon.waited_accesses, "longest wait", env.dtcm_mon.max_wait);
    $display("ib_tb: DTCM loads %0d, longest wait from execute %0d; %0d waited reads at the port",
             env.dtcm_mon.load_accesses, env.dtcm_mon.load_max_wait, env.dtcm_mon.waited_reads);
    $display("ib_tb: DTCM contention: %0d core accesses met an AXI-side request for %s",
             env.dtcm_mon.contended_accesses, "their bank");
    $display("ib_tb: (%0d contended request cycles), %0d AXI-side DTCM grants",
             env.dtcm_mon.contended_cycles, env.dtcm_mon.axi_grants);
    $display("ib_tb: DTCM port: %0d forced-drain, %0d locked-drain, %0d urgent-load %s %0d, %s %0d",
             env.cov_dtcm.n_forced, env.cov_dtcm.n_locked, env.cov_dtcm.n_urgent_load,
             "request cycles; starved", env.cov_dtcm.n_starved, "grants after 4 cycles",
             env.cov_dtcm.n_wait_max);
    $display("ib_tb: DTCM port: %0d request cycles on a bank claimed after a refusal",
             env.cov_dtcm.n_claimed);
    if (drain_checks && !failed) begin
      if (env.dtcm_mon.contended_accesses == 0) fail("no core access met DMA on its bank");
      if (env.cov_dtcm.n_forced == 0) fail("the store buffer's drain was never forced");
      if (env.cov_dtcm.n_locked == 0) fail("no forced drain was refused and kept its port");
      if (env.cov_dtcm.n_starved + env.cov_dtcm.n_claimed == 0) begin
        fail("the DTCM arbiter never gave the core priority after a lost cycle");
      end
    end
    if (!bench) return;
    if (failed || env.dtcm_mon.accesses == 0) begin
      ib_bench_stats::metric_line("dtcm_core_wait_max_cycles", "not measured", "<= 4", 1'b0);
      fail("DTCM wait not measured (the program failed or made no DTCM access)");
    end else if (env.dtcm_mon.contended_accesses == 0) begin
      ib_bench_stats::metric_line("dtcm_core_wait_max_cycles", "not measured", "<= 4", 1'b0);
      fail("DTCM wait not measured: no core access met DMA on its bank");
    end else begin
      ib_bench_stats::metric_line("dtcm_core_wait_max_cycles", $sformatf(
                                  "%0d", env.dtcm_mon.worst_wait()), "<= 4",
                                  env.dtcm_mon.worst_wait() <= 4);
    end
  endfunction
endclass
