// ib_checker: the scoreboard of the retire stream.
//
// Each record goes to the reference model in program order (ib_model_retire, or
// ib_model_interrupt for an interrupt record); the first mismatch fails the test and every
// later record is ignored (with +trace_after_mismatch, later retirements still go to the trace
// and the tohost store still ends the run, so that Spike can check the rest). Retired instructions are written to the trace (+trace) in Spike's
// commit-log format. Stores with an effect on the test bench are decoded here: the tohost store
// ends the test with its value; stores to the measurement registers open and close the window
// whose retirements (PC, length, cycle) the bench measurements read; a store to the NMI arm
// register queues an NMI request (its retirement cycle and the delay written) for the NMI test.
class ib_checker;
  localparam bit [31:0] BenchCtrlAddr = 32'h4000_0F00;
  localparam bit [31:0] BenchCyclesAddr = 32'h4000_0F04;
  localparam bit [31:0] BenchInstretAddr = 32'h4000_0F08;
  localparam bit [31:0] NmiArmAddr = 32'h4000_0F10;
  localparam bit [31:0] BenchStart = 32'd1;
  localparam bit [31:0] BenchStop = 32'd2;

  ib_tb_cfg        cfg;
  int              trace_fd;

  // End of test
  bit              done;
  bit              failed;
  string           fail_msg;
  bit [31:0]       exit_value;
  longint unsigned end_cycle;

  // Counts
  longint unsigned records;
  longint unsigned retired;
  longint unsigned traps;
  longint unsigned irqs;

  // Measurement window
  bit              win_open;
  bit              win_done;
  longint unsigned win_start_cycle;
  longint unsigned win_stop_cycle;
  bit [31:0]       win_pc[$];
  int unsigned     win_len[$];
  longint unsigned win_cycle[$];
  bit              prog_cycles_valid;
  bit              prog_instret_valid;
  bit [31:0]       prog_cycles;
  bit [31:0]       prog_instret;

  // NMI requests of the program (stores to NmiArmAddr), oldest first
  longint unsigned nmi_arm_cycle[$];
  int unsigned     nmi_arm_delay[$];

  function new(ib_tb_cfg cfg);
    this.cfg = cfg;
    trace_fd = 0;
    failed = 1'b0;
    fail_msg = "";
    restart();
  endfunction

  // Clears the end-of-test state and the counts (a new run after a reset).
  function void restart();
    done = 1'b0;
    exit_value = '0;
    end_cycle = 0;
    records = 0;
    retired = 0;
    traps = 0;
    irqs = 0;
    win_open = 1'b0;
    win_done = 1'b0;
    win_start_cycle = 0;
    win_stop_cycle = 0;
    win_pc.delete();
    win_len.delete();
    win_cycle.delete();
    prog_cycles_valid = 1'b0;
    prog_instret_valid = 1'b0;
    prog_cycles = '0;
    prog_instret = '0;
    nmi_arm_cycle.delete();
    nmi_arm_delay.delete();
  endfunction

  function void open_trace();
    if (cfg.trace_file != "") begin
      trace_fd = $fopen(cfg.trace_file, "w");
      if (trace_fd == 0) fail($sformatf("cannot write the trace file %s", cfg.trace_file));
    end
  endfunction

  function void close_trace();
    if (trace_fd != 0) $fclose(trace_fd);
    trace_fd = 0;
  endfunction

  function void fail(string msg);
    if (!failed) begin
      failed = 1'b1;
      fail_msg = msg;
      $display("[%0t] checker: ERROR %s", $time, msg);
    end
  endfunction

  function void record(ib_if_pkg::ib_retire_t r, longint unsigned cycle);
    int rc;
    if (done) return;
    if (failed) begin
      if (cfg.trace_after_mismatch && !r.irq && !r.trap) begin
        write_trace(r);
        if (r.mem_valid && r.mem_we) store_effect(r, cycle);
        if (done) begin
          $display("checker: after the mismatch the program ended with tohost 0x%08x", exit_value);
        end
      end
      return;
    end
    records++;
    if (r.irq) begin
      irqs++;
      rc = ib_model_interrupt(r.cause, r.pc);
      if (rc != 0)
        fail($sformatf(
             "interrupt record (cause 0x%08x, mepc 0x%08x) at cycle %0d: %s",
             r.cause,
             r.pc,
             cycle,
             "the reference model disagrees"
             ));
      return;
    end
    rc = ib_model_retire(
      r.pc,
      r.raw,
      r.rvc,
      r.rd_we,
      32'(r.rd),
      r.rd_wdata,
      r.mem_valid,
      r.mem_we,
      r.mem_addr,
      32'(r.mem_be),
      r.mem_wdata,
      r.trap,
      r.cause,
      r.tval
    );
    if (rc != 0) begin
      if (cfg.trace_after_mismatch && !r.trap) write_trace(r);
      fail($sformatf(
           "reference model mismatch at pc 0x%08x (instruction 0x%08x) at cycle %0d",
           r.pc,
           r.raw,
           cycle
           ));
      return;
    end
    if (r.trap) begin
      traps++;
      return;
    end
    retired++;
    write_trace(r);
    if (win_open) begin
      win_pc.push_back(r.pc);
      win_len.push_back(r.rvc ? 2 : 4);
      win_cycle.push_back(cycle);
    end
    if (r.mem_valid && r.mem_we) store_effect(r, cycle);
  endfunction

  function void store_effect(ib_if_pkg::ib_retire_t r, longint unsigned cycle);
    bit [31:0] word_addr;
    word_addr = {r.mem_addr[31:2], 2'b00};
    if (word_addr == cfg.tohost_addr) begin
      done = 1'b1;
      exit_value = r.mem_wdata;
      end_cycle = cycle;
    end else if (word_addr == BenchCtrlAddr && r.mem_wdata == BenchStart) begin
      win_open = 1'b1;
      win_done = 1'b0;
      win_start_cycle = cycle;
      win_pc.delete();
      win_len.delete();
      win_cycle.delete();
    end else if (word_addr == BenchCtrlAddr && r.mem_wdata == BenchStop && win_open) begin
      win_open = 1'b0;
      win_done = 1'b1;
      win_stop_cycle = cycle;
    end else if (word_addr == BenchCyclesAddr) begin
      prog_cycles = r.mem_wdata;
      prog_cycles_valid = 1'b1;
    end else if (word_addr == BenchInstretAddr) begin
      prog_instret = r.mem_wdata;
      prog_instret_valid = 1'b1;
    end else if (word_addr == NmiArmAddr) begin
      nmi_arm_cycle.push_back(cycle);
      nmi_arm_delay.push_back(r.mem_wdata);
    end
  endfunction

  // One line in Spike's --log-commits format, with the privilege the instruction ran in.
  function void write_trace(ib_if_pkg::ib_retire_t r);
    string line;
    if (trace_fd == 0) return;
    if (r.rvc) line = $sformatf("core   0: %0d 0x%08x (0x%04x)", r.priv, r.pc, r.raw[15:0]);
    else line = $sformatf("core   0: %0d 0x%08x (0x%08x)", r.priv, r.pc, r.raw);
    if (r.rd_we && r.rd != 5'd0) begin
      if (r.rd < 5'd10) line = {line, $sformatf(" x%0d  0x%08x", r.rd, r.rd_wdata)};
      else line = {line, $sformatf(" x%0d 0x%08x", r.rd, r.rd_wdata)};
    end
    if (r.mem_valid && r.mem_we) begin
      int unsigned offset;
      int unsigned size;
      bit [31:0] value;
      offset = 0;
      while (offset < 3 && !r.mem_be[offset]) offset++;
      size = $countones(r.mem_be);
      value = r.mem_wdata >> (8 * offset);
      if (size == 1) begin
        line = {
          line, $sformatf(" mem 0x%08x 0x%02x", {r.mem_addr[31:2], 2'b00} + offset, value[7:0])
        };
      end else if (size == 2) begin
        line = {
          line, $sformatf(" mem 0x%08x 0x%04x", {r.mem_addr[31:2], 2'b00} + offset, value[15:0])
        };
      end else begin
        line = {line, $sformatf(" mem 0x%08x 0x%08x", {r.mem_addr[31:2], 2'b00} + offset, value)};
      end
    end else if (r.mem_valid) begin
      line = {line, $sformatf(" mem 0x%08x", r.mem_addr)};
    end
    $fdisplay(trace_fd, "%s", line);
  endfunction
endclass
