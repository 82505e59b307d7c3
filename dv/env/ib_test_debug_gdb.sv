// ib_test_debug_gdb: gdb-multiarch drives the debug module through OpenOCD's GDB server
// (target extended-remote on 127.0.0.1) and the test bench's JTAG path (doc/debug.rst,
// "Tests"). The core starts with dv/tests/cases/debug_gdb_boot.S (+elf), which spins; OpenOCD
// (dv/debug/openocd.cfg, a GDB port free at run time, ending when GDB detaches) and GDB with
// dv/debug/debug_gdb.gdb on debug_gdb.elf (beside the boot program) are started; the script
// halts the core, loads the program into ITCM and DTCM, breaks at a function, reads its
// argument and a variable, stops at the end of test and lets the program end. The reference
// model follows: the debugger's TCM writes reach it through the store monitor, its register
// writes (the new pc) through the checker. Passes when both processes exit with status 0 and
// the loaded program ends with code 0; fails on a missing tool, as ib_test_debug_openocd.
class ib_test_debug_gdb extends ib_test_debug_openocd;
  function new(ib_env env);
    super.new(env);
  endfunction

  // The program GDB loads: the boot program's file name without "_boot".
  function string gdb_elf();
    int n;
    n = cfg.elf.len();
    if (n > 9 && cfg.elf.substr(n - 9, n - 1) == "_boot.elf") begin
      return {cfg.elf.substr(0, n - 10), ".elf"};
    end
    fail($sformatf("the boot program %s is not named <program>_boot.elf", cfg.elf));
    return "";
  endfunction

  virtual function void start_clients();
    string cmd;
    string elf;
    int    gdb_port;
    elf = gdb_elf();
    gdb_port = ib_rbb_free_port();
    if (failed) return;
    if (gdb_port <= 0) begin
      fail("no free port on 127.0.0.1 for the GDB server");
      return;
    end
    cmd = $sformatf("exec timeout %0d openocd", ClientSeconds);
    cmd = {cmd, $sformatf(" -c \"set ib_rbb_port %0d; set ib_gdb_port %0d\"", rbb_port, gdb_port)};
    cmd = {cmd, " -f dv/debug/openocd.cfg"};
    cmd = {cmd, " -c \"init; ib.cpu configure -event gdb-detach {shutdown}\""};
    cmd = {cmd, $sformatf(" > %s.openocd 2>&1", client_log)};
    spawn("openocd", cmd);
    cmd = $sformatf("exec timeout %0d gdb-multiarch -batch -nx", ClientSeconds);
    cmd = {cmd, " -ex \"set tcp connect-timeout 300\" -ex \"set remotetimeout 120\""};
    cmd = {cmd, $sformatf(" -ex \"target extended-remote 127.0.0.1:%0d\"", gdb_port)};
    cmd = {cmd, $sformatf(" -x dv/debug/debug_gdb.gdb %s > %s 2>&1", elf, client_log)};
    spawn("gdb-multiarch", cmd);
  endfunction
endclass
