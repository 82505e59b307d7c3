// ib_test_prog: runs one program (+elf) from the ITCM to its tohost store with every retirement
// checked, and with +bench=<metric> reports that measurement of the program's window:
// ftl_ipc (mcycle/minstret reported by the program, cross-checked against the test bench's
// counts), alu_pair_ipc (retire timestamps), branch_taken_predicted_bubbles and
// branch_mispredict_cycles (retire timestamps of the branch at +bench_pc).
class ib_test_prog extends ib_test_base;
  function new(ib_env env);
    super.new(env);
  endfunction

  virtual task run();
    bit ok;
    start_program(ok);
    if (ok) wait_end();
    memory_check();
    check_end();
    if (cfg.bench != "") bench_report();
    report();
  endtask

  function void bench_report();
    ib_bench_stats stats;
    stats = new(env.scoreboard);
    case (cfg.bench)
      "ftl_ipc": report_ftl_ipc(stats);
      "alu_pair_ipc": report_ipc(stats, "alu_pair_ipc", 1.9);
      "branch_taken_predicted_bubbles": report_taken(stats);
      "branch_mispredict_cycles": report_mispredict(stats);
      default: fail($sformatf("unknown measurement +bench=%s", cfg.bench));
    endcase
  endfunction

  function void not_measured(string metric, string target, string why);
    ib_bench_stats::metric_line(metric, "not measured", target, 1'b0);
    fail($sformatf("%s not measured: %s", metric, why));
  endfunction

  // IPC from the program's own mcycle and minstret deltas; the test bench's count of the
  // window must agree within 32 instructions and 32 cycles (the marker stores, the counter
  // reads and the calls around them).
  function void report_ftl_ipc(ib_bench_stats stats);
    real ipc;
    longint signed d_instr;
    longint signed d_cycles;
    if (failed) begin
      not_measured("ftl_ipc", ">= 1.25", "the program failed");
      return;
    end
    if (!stats.window_ok() || !env.scoreboard.prog_cycles_valid ||
        !env.scoreboard.prog_instret_valid || env.scoreboard.prog_cycles == 0) begin
      not_measured("ftl_ipc", ">= 1.25", "no measurement window with mcycle/minstret report");
      return;
    end
    ipc = real'(env.scoreboard.prog_instret) / real'(env.scoreboard.prog_cycles);
    d_instr = longint'(env.scoreboard.win_pc.size()) - longint'(env.scoreboard.prog_instret);
    d_cycles = longint'(env.scoreboard.win_stop_cycle - env.scoreboard.win_start_cycle) -
        longint'(env.scoreboard.prog_cycles);
    $display("ib_tb: window: program mcycle %0d minstret %0d; test bench cycles %0d retired %0d",
             env.scoreboard.prog_cycles, env.scoreboard.prog_instret,
             env.scoreboard.win_stop_cycle - env.scoreboard.win_start_cycle,
             env.scoreboard.win_pc.size());
    if (d_instr > 32 || d_instr < -32 || d_cycles > 32 || d_cycles < -32) begin
      fail("ftl_ipc: mcycle/minstret disagree with the test bench's count of the window");
    end
    ib_bench_stats::metric_line("ftl_ipc", $sformatf("%0.3f", ipc), ">= 1.25", ipc >= 1.25);
  endfunction

  function void report_ipc(ib_bench_stats stats, string metric, real target);
    real ipc;
    string target_text;
    target_text = $sformatf(">= %0.2g", target);
    if (failed) begin
      not_measured(metric, target_text, "the program failed");
      return;
    end
    if (!stats.window_ok()) begin
      not_measured(metric, target_text, stats.note);
      return;
    end
    ipc = stats.window_ipc();
    $display("ib_tb: window: %0d retired in %0d cycles", env.scoreboard.win_pc.size(),
             env.scoreboard.win_stop_cycle - env.scoreboard.win_start_cycle);
    ib_bench_stats::metric_line(metric, $sformatf("%0.3f", ipc), target_text, ipc >= target);
  endfunction

  function void report_taken(ib_bench_stats stats);
    int bubbles;
    int unsigned samples;
    if (failed || !stats.window_ok()) begin
      not_measured("branch_taken_predicted_bubbles", "<= 1",
                   failed ? "the program failed" : stats.note);
      return;
    end
    bubbles = stats.taken_bubbles(cfg.bench_pc, samples);
    if (bubbles < 0) begin
      not_measured("branch_taken_predicted_bubbles", "<= 1", stats.note);
      return;
    end
    $display("ib_tb: taken branch at 0x%08x: %0d instances measured", cfg.bench_pc, samples);
    ib_bench_stats::metric_line("branch_taken_predicted_bubbles", $sformatf("%0d", bubbles), "<= 1",
                                bubbles <= 1);
  endfunction

  function void report_mispredict(ib_bench_stats stats);
    int cycles;
    int unsigned samples;
    int unsigned mispredicts;
    if (failed || !stats.window_ok()) begin
      not_measured("branch_mispredict_cycles", "<= 4", failed ? "the program failed" : stats.note);
      return;
    end
    cycles = stats.mispredict_cycles(cfg.bench_pc, samples, mispredicts);
    if (cycles < 0) begin
      not_measured("branch_mispredict_cycles", "<= 4", stats.note);
      return;
    end
    $display("ib_tb: branch at 0x%08x: %0d instances, %0d mispredicted", cfg.bench_pc, samples,
             mispredicts);
    ib_bench_stats::metric_line("branch_mispredict_cycles", $sformatf("%0d", cycles), "<= 4",
                                cycles <= 4);
  endfunction
endclass
