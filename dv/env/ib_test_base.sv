// ib_test_base: what every test shares: the run of one program from reset to the tohost
// store, the cycle watchdog (+timeout, counted from the core's start), a test's own per-cycle
// work beside the program until its end, the end-of-test checks and the final report (cycles,
// retired instructions, IPC, then "PASS <name>" or "FAIL <name>: <first failure>").
class ib_test_base;
  ib_env     env;
  ib_tb_cfg  cfg;
  bit        failed;
  string     fail_reason;
  bit        stop;         // the program has ended: drive_and_watch leaves its loop

  function new(ib_env env);
    this.env = env;
    this.cfg = env.cfg;
    failed = 1'b0;
    fail_reason = "";
    stop = 1'b0;
  endfunction

  virtual task run();
  endtask

  function void fail(string reason);
    if (!failed) begin
      failed = 1'b1;
      fail_reason = reason;
      $display("[%0t] test: ERROR %s", $time, reason);
    end
  endfunction

  // Reset, load and start; returns 0 if the load failed (the test has failed then).
  task start_program(output bit ok);
    env.reset_dut(8);
    env.load_program(ok);
    if (!ok) begin
      fail($sformatf("program load: %s", env.load_error));
      return;
    end
    env.start_core();
  endtask

  // Waits for the end of the test: the tohost store, a checker failure, an agent error or the
  // watchdog.
  task wait_end();
    forever begin
      string agent_msg;
      @(env.ctrl.cb);
      if (env.scoreboard.done) break;
      if (env.scoreboard.failed && !cfg.trace_after_mismatch) break;
      agent_msg = env.agent_error();
      if (agent_msg != "") begin
        fail(agent_msg);
        break;
      end
      if (env.cycle() - env.start_cycle > cfg.timeout_cycles) begin
        fail($sformatf("watchdog: no end of test after %0d cycles", cfg.timeout_cycles));
        break;
      end
    end
  endtask

  // A test's work on each clock edge while the program runs (driving its inputs, watching its
  // retirements); it loops until stop is set.
  virtual task drive_and_watch();
  endtask

  // Runs drive_and_watch beside the program until the end of the test (wait_end), then sets
  // stop (the loop ends at its next pass) and waits one core clock edge; the test lowers the
  // lines it drives after that.
  task drive_until_end();
    fork
      drive_and_watch();
    join_none
    wait_end();
    stop = 1'b1;
    @(env.ctrl.cb);
  endtask

  // The end-of-test comparison of the TCMs and the AXI memory image with the model, after
  // DrainCycles in which the store buffer and the scrubber finish (ib_mem_compare). Called by
  // every test before check_end, once the test's own traffic has drained.
  localparam int unsigned DrainCycles = 64;
  task memory_check();
    string err;
    if (failed || env.scoreboard.failed || !env.scoreboard.done) return;
    repeat (DrainCycles) @(env.ctrl.cb);
    env.mem_cmp.compare(err);
    if (err != "") fail(err);
    $display("ib_tb: host reads compared with the model: %0d words", env.host.model_words_checked);
  endtask

  // Checks of the end of test: the scoreboard, the exit code, the model's count.
  function void check_end();
    string agent_msg;
    if (env.scoreboard.failed) fail(env.scoreboard.fail_msg);
    agent_msg = env.agent_error();
    if (agent_msg != "") fail(agent_msg);
    if (failed) return;
    if (!env.scoreboard.done) begin
      fail("the program did not end");
      return;
    end
    if (!env.scoreboard.exit_value[0]) begin
      fail($sformatf("tohost written with 0x%08x (bit 0 clear)", env.scoreboard.exit_value));
    end else if (env.scoreboard.exit_value[31:1] != 0) begin
      fail($sformatf(
           "the program failed with code %0d (0x%0x)",
           env.scoreboard.exit_value[31:1],
           env.scoreboard.exit_value[31:1]
           ));
    end
    agent_msg = env.store_mon.end_error();
    if (agent_msg != "") fail(agent_msg);
    agent_msg = env.scoreboard.trap_slot_error();
    if (agent_msg != "") fail(agent_msg);
    if (ib_model_retired() != env.scoreboard.retired) begin
      fail($sformatf(
           "retired count: test bench %0d, reference model %0d",
           env.scoreboard.retired,
           ib_model_retired()
           ));
    end
  endfunction

  // Writes a DTCM word through the slave port; the model hears of it.
  task write_word(bit [31:0] addr, bit [31:0] value);
    ib_axi_txn t;
    int unsigned lane;
    lane = addr & (cfg.axi_data_bytes - 1);
    t = new(cfg.axi_data_bytes);
    t.write = 1'b1;
    t.id = 4'($urandom);
    t.addr = addr & ~(cfg.axi_data_bytes - 1);
    t.len = 8'd0;
    t.data.push_back(64'(value) << (8 * lane));
    t.strb.push_back(8'(8'h0f << lane));
    t.notify_model = 1'b1;
    env.host.queue(t);
    env.host.wait_done(t);
  endtask

  // Points the start-up code's trap hook (ib_trap_hook, read before .bss is cleared) at the
  // program's function named handler, through the slave port.
  task set_trap_hook(string handler);
    bit [31:0] hook_addr;
    bit [31:0] handler_addr;
    if (ib_model_symbol_prefix(
        "ib_trap_hook", 0, hook_addr
      ) == 0 || ib_model_symbol_prefix(
        handler, 0, handler_addr
      ) == 0) begin
      fail($sformatf("the program has no symbols ib_trap_hook and %s", handler));
      return;
    end
    write_word(hook_addr, handler_addr);
  endtask

  function longint unsigned run_cycles();
    if (env.scoreboard.done) return env.scoreboard.end_cycle - env.start_cycle + 1;
    return env.cycle() - env.start_cycle;
  endfunction

  function void report();
    longint unsigned cycles;
    real ipc;
    cycles = run_cycles();
    ipc = (cycles == 0) ? 0.0 : real'(env.scoreboard.retired) / real'(cycles);
    env.periph.flush_console();
    env.scoreboard.close_trace();
    $display("ib_tb: config %s, test %s, program %s", cfg.cfg_name, cfg.test_name, cfg.elf);
    $display("ib_tb: cycles %0d, retired %0d, traps %0d, ipc %0.3f", cycles,
             env.scoreboard.retired, env.scoreboard.traps, ipc);
    if (failed) $display("FAIL %s: %s", cfg.run_name, fail_reason);
    else $display("PASS %s", cfg.run_name);
  endfunction
endclass
