// ib_test_apb_idle: while a program runs, random reads and writes on the APB4 debug port at
// addresses outside the debug module's register map (doc/debug.rst, 0x200 and above): every
// access must complete within the agent's wait limit with PSLVERR set, a read must return 0,
// and the program must still pass undisturbed.
class ib_test_apb_idle extends ib_test_base;
  localparam int unsigned Transfers = 16;

  bit apb_done;

  function new(ib_env env);
    super.new(env);
    apb_done = 1'b0;
  endfunction

  task apb_sequence();
    for (int unsigned i = 0; i < Transfers; i++) begin
      bit          write;
      bit [11:0]   addr;
      bit [31:0]   rdata;
      bit          slverr;
      bit          timeout;
      int unsigned wait_cycles;
      write = 1'($urandom);
      addr = {10'($urandom_range(1023, 128)), 2'b00};
      env.apb.transfer(write, addr, $urandom, 4'($urandom), rdata, slverr, timeout, wait_cycles);
      if (timeout) begin
        fail($sformatf(
             "APB %s at 0x%03x: no PREADY within %0d cycles",
             write ? "write" : "read",
             addr,
             env.apb.max_wait
             ));
      end else if (!slverr) begin
        fail($sformatf(
             "APB %s at 0x%03x completed after %0d cycles without PSLVERR",
             write ? "write" : "read",
             addr,
             wait_cycles
             ));
      end else if (!write && rdata != '0) begin
        fail($sformatf("APB read at 0x%03x returned 0x%08x, idle value 0", addr, rdata));
      end
    end
    apb_done = 1'b1;
  endtask

  virtual task run();
    bit ok;
    longint unsigned limit;
    start_program(ok);
    if (ok) begin
      fork
        apb_sequence();
      join_none
      wait_end();
      limit = env.cycle() + 100000;
      while (!apb_done && env.cycle() < limit) @(env.ctrl.cb);
      if (!apb_done) fail("APB sequence did not finish");
    end
    memory_check();
    check_end();
    $display("ib_tb: APB transfers %0d", env.apb.transfers);
    report();
  endtask
endclass
