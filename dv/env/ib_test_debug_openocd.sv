// ib_test_debug_openocd: OpenOCD 0.12 drives the debug module through the test bench's JTAG
// TAP and debug transport model (dv/debug/ib_jtag_dtm.sv) while dv/tests/cases/
// debug_openocd.S runs under the reference-model checker (doc/debug.rst, "Tests").
// The test opens the remote_bitbang server on 127.0.0.1 (a port the kernel chooses), switches
// the debug port to the DTM and starts `openocd` with dv/debug/openocd.cfg and the script
// dv/debug/debug_openocd.tcl, which connects, examines the hart, halts it, reads every GPR
// (the program's known values) and a set of CSRs (misa and mhartid from the specification,
// mtvec from the program), writes every GPR and scratch CSRs and reads them back, writes and
// reads memory through system-bus access, sets a hardware breakpoint (a trigger), single-steps
// and resumes; the program then checks what the debugger wrote. The expected values come from
// the debugger's view against the program's known state; every abstract register access that
// the core answers is also checked against the reference model (ib_checker).
// Passes when the debugger exits with status 0 and the program ends with code 0. Fails when
// the debugger is missing (exit status 127), fails, or runs past its wall-clock limit
// (ClientSeconds), and when the program does not end within the cycle watchdog.
// The debugger's output goes to <trace>.client.log beside the test's log.

// The remote_bitbang server and the debugger processes (dv/debug/ib_rbb_server.cc).
import "DPI-C" function int ib_rbb_open();
import "DPI-C" function int ib_rbb_free_port();
import "DPI-C" function int ib_rbb_spawn(input string cmd);
import "DPI-C" function int ib_rbb_reap(
  input int pid,
  output int status
);
import "DPI-C" function void ib_rbb_kill(input int pid);
import "DPI-C" function void ib_rbb_close();
import "DPI-C" function void ib_rbb_counts(
  output longint unsigned pin_writes,
  output longint unsigned reads
);

class ib_test_debug_openocd extends ib_test_base;
  localparam int unsigned ClientSeconds = 480;
  localparam int unsigned PollCycles = 2000;
  localparam longint unsigned EndCycles = 400000;

  string client_log;
  int    rbb_port;
  int    pids[$];
  string names[$];

  function new(ib_env env);
    super.new(env);
    client_log = "";
    rbb_port = -1;
  endfunction

  function bit [31:0] symbol(string name);
    bit [31:0] addr;
    if (ib_model_symbol_prefix(name, 0, addr) == 0) begin
      fail($sformatf("the program has no symbol %s", name));
      return '0;
    end
    return addr;
  endfunction

  // The Tcl variables that tell the script the program's addresses.
  virtual function string tcl_vars();
    string v;
    v = $sformatf("set ib_sym_wait 0x%08x; ", symbol("ib_ocd_wait"));
    v = {v, $sformatf("set ib_sym_check 0x%08x; ", symbol("ib_ocd_check"))};
    v = {v, $sformatf("set ib_sym_target 0x%08x; ", symbol("ib_ocd_target"))};
    v = {v, $sformatf("set ib_sym_step_next 0x%08x; ", symbol("ib_ocd_step_next"))};
    v = {v, $sformatf("set ib_sym_buf 0x%08x; ", symbol("ib_ocd_buf"))};
    v = {v, $sformatf("set ib_sym_data 0x%08x; ", symbol("ib_ocd_data"))};
    v = {v, $sformatf("set ib_sym_trap 0x%08x; ", symbol("ib_trap_entry"))};
    v = {v, $sformatf("set ib_hart_id %0d", cfg.hart_id)};
    return v;
  endfunction

  // Starts the debugger processes; each one's exit status is checked.
  virtual function void start_clients();
    string cmd;
    cmd = $sformatf("exec timeout %0d openocd", ClientSeconds);
    cmd = {cmd, $sformatf(" -c \"set ib_rbb_port %0d; set ib_gdb_port disabled; ", rbb_port)};
    cmd = {cmd, tcl_vars(), "\" -f dv/debug/openocd.cfg -f dv/debug/debug_openocd.tcl"};
    cmd = {cmd, $sformatf(" > %s 2>&1", client_log)};
    spawn("openocd", cmd);
  endfunction

  function void spawn(string name, string cmd);
    int pid;
    pid = ib_rbb_spawn(cmd);
    if (pid <= 0) begin
      fail($sformatf("cannot start %s", name));
      return;
    end
    $display("ib_tb: started %s (pid %0d): %s", name, pid, cmd);
    pids.push_back(pid);
    names.push_back(name);
  endfunction

  // Waits until every debugger process has ended (checking each exit status) and the program
  // has ended, or a limit is reached.
  task wait_clients();
    bit running[$];
    int unsigned left;
    foreach (pids[i]) running.push_back(1'b1);
    left = pids.size();
    while (left > 0 && !failed) begin
      repeat (PollCycles) @(env.ctrl.cb);
      foreach (pids[i]) begin
        int status;
        if (running[i] && ib_rbb_reap(pids[i], status) != 0) begin
          running[i] = 1'b0;
          left--;
          $display("ib_tb: %s exited with status %0d at cycle %0d", names[i], status, env.cycle());
          if (status == 127) fail($sformatf("%s is not installed (exit status 127)", names[i]));
          else if (status == 124) fail($sformatf("%s ran past %0d s", names[i], ClientSeconds));
          else if (status != 0)
            fail($sformatf("%s failed with exit status %0d (see %s)", names[i], status, client_log
                 ));
        end
      end
      if (env.scoreboard.failed) break;
      if (env.cycle() - env.start_cycle > cfg.timeout_cycles) begin
        fail($sformatf("watchdog: the debugger did not finish within %0d cycles", cfg.timeout_cycles
             ));
      end
    end
    foreach (pids[i]) begin
      if (running[i]) begin
        ib_rbb_kill(pids[i]);
        $display("ib_tb: %s stopped", names[i]);
      end
    end
  endtask

  task wait_program_end();
    longint unsigned limit;
    limit = env.cycle() + EndCycles;
    while (!env.scoreboard.done && !env.scoreboard.failed && env.cycle() < limit) begin
      @(env.ctrl.cb);
    end
  endtask

  virtual task start_target(output bit ok);
    start_program(ok);
  endtask

  virtual task run();
    bit ok;
    longint unsigned pin_writes;
    longint unsigned reads;
    client_log = (cfg.trace_file != "") ? {cfg.trace_file.substr(0, cfg.trace_file.len() - 7),
                                           ".client.log"} : {cfg.run_name, ".client.log"};
    start_target(ok);
    if (ok) begin
      env.ctrl.jtag_sel = 1'b1;
      rbb_port = ib_rbb_open();
      if (rbb_port <= 0) fail("cannot open the remote_bitbang server on 127.0.0.1");
      else $display("ib_tb: remote_bitbang server on 127.0.0.1:%0d", rbb_port);
      if (!failed) start_clients();
      if (!failed) wait_clients();
      if (!failed) wait_program_end();
      ib_rbb_counts(pin_writes, reads);
      $display("ib_tb: JTAG pin writes %0d, TDO reads %0d", pin_writes, reads);
      ib_rbb_close();
    end
    memory_check();
    check_end();
    report();
  endtask
endclass
