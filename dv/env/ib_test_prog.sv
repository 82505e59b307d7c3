// ib_test_prog: runs one program (+elf) from the ITCM to its tohost store with every retirement
// checked, and with +bench=<metric> reports that measurement of the program's window:
// ftl_ipc (mcycle/minstret reported by the program, cross-checked against the test bench's
// counts), alu_pair_ipc (retire timestamps), branch_taken_predicted_bubbles and
// branch_mispredict_cycles (retire timestamps of the branch at +bench_pc), dcache (the D-cache
// figures of dcache_bench, from retire timestamps and the program's instruction words).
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
      "dcache": report_dcache(stats);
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

  // The instruction word at pc in the program image.
  function bit [31:0] instr_at(bit [31:0] pc);
    bit [31:0] w0;
    bit [31:0] w1;
    w0 = ib_model_image_read(pc & ~32'd3);
    w1 = ib_model_image_read((pc & ~32'd3) + 4);
    return pc[1] ? {w1[15:0], w0[31:16]} : w0;
  endfunction

  // D-cache figures (dcache_bench). A sample is a word load in the window whose next
  // retirement is the instruction after it, reading the load's destination; its use gap is the
  // cycles from the last retirement in a cycle before the load's (the instruction group ahead
  // of the load's, which leaves writeback while the load waits in the memory stage) to the
  // retirement of the use. Samples
  // are classed by the load's base register: s1 (x9) DTCM, s2 (x18) a D-cache hit, s3 (x19) a
  // D-cache miss. The stream: the loads with base a2 (x12), their bytes over the cycles from
  // the first one's retirement to the last one's. dcache_load_hit_use_cycles must equal the
  // DTCM figure of the same run; the other two have no target in the specification.
  localparam int unsigned RegDtcm = 9;
  localparam int unsigned RegHit = 18;
  localparam int unsigned RegMiss = 19;
  localparam int unsigned RegStream = 12;
  function void report_dcache(ib_bench_stats stats);
    longint unsigned sum[3];
    int unsigned n[3];
    longint unsigned stream_first;
    longint unsigned stream_last;
    longint unsigned stream_loads;
    real use_gap[3];
    real stream_bpc;
    string dtcm_text;
    if (failed || !stats.window_ok()) begin
      not_measured("dcache_load_hit_use_cycles", "== DTCM",
                   failed ? "the program failed" : stats.note);
      return;
    end
    foreach (n[k]) begin
      n[k] = 0;
      sum[k] = 0;
    end
    stream_loads = 0;
    stream_first = 0;
    stream_last = 0;
    for (int unsigned i = 1; i + 1 < env.scoreboard.win_pc.size(); i++) begin
      bit [31:0] in;
      bit [31:0] use_in;
      int k;
      int anchor;
      in = instr_at(env.scoreboard.win_pc[i]);
      if (in[6:0] != 7'h03 || in[14:12] != 3'b010) continue;
      if (in[19:15] == 5'(RegStream)) begin
        if (stream_loads == 0) stream_first = env.scoreboard.win_cycle[i];
        stream_last = env.scoreboard.win_cycle[i];
        stream_loads++;
        continue;
      end
      k = in[19:15] == 5'(RegDtcm) ? 0 : in[19:15] == 5'(RegHit) ? 1 :
          in[19:15] == 5'(RegMiss) ? 2 : -1;
      if (k < 0 || env.scoreboard.win_pc[i+1] != env.scoreboard.win_pc[i] + 4) continue;
      use_in = instr_at(env.scoreboard.win_pc[i+1]);
      if (use_in[19:15] != in[11:7]) continue;
      // The anchor: the last retirement in an earlier cycle than the load's (an instruction
      // paired with the load retires with it, after the load's answer).
      anchor = int'(i) - 1;
      while (anchor > 0 && env.scoreboard.win_cycle[anchor] == env.scoreboard.win_cycle[i]) begin
        anchor--;
      end
      if (env.scoreboard.win_cycle[anchor] == env.scoreboard.win_cycle[i]) continue;
      sum[k] += env.scoreboard.win_cycle[i+1] - env.scoreboard.win_cycle[anchor];
      n[k]++;
    end
    if (n[0] == 0 || n[1] == 0 || n[2] == 0 || stream_loads < 2) begin
      not_measured("dcache_load_hit_use_cycles", "== DTCM", "no samples in the window");
      return;
    end
    foreach (n[k]) use_gap[k] = real'(sum[k]) / real'(n[k]);
    stream_bpc = real'(4 * (stream_loads - 1)) / real'(stream_last - stream_first);
    $display("ib_tb: dcache samples: DTCM %0d, hit %0d, miss %0d, stream loads %0d", n[0], n[1],
             n[2], stream_loads);
    dtcm_text = $sformatf("== DTCM %0.2f", use_gap[0]);
    ib_bench_stats::metric_line("dcache_load_hit_use_cycles", $sformatf("%0.2f", use_gap[1]),
                                dtcm_text, use_gap[1] == use_gap[0]);
    $display("dcache_miss_first_use_cycles: %0.2f (no target stated) measured", use_gap[2]);
    $display("dcache_stream_read_bytes_per_cycle: %0.3f (no target stated) measured", stream_bpc);
  endfunction
endclass
