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
// A controller entry (an interrupt record with mcause 0x8000_000B) goes to the model with the
// source and priority of the core's acknowledge (ib_model_irq_entry); after every cycle the
// model's pops of the nesting stack must equal the core's pop pulses (irq_mret).
// The integer registers as the checked records wrote them (gpr) and the PC of the last checked
// record (last_pc) are kept for the debug tests' expected values; so are the slot of the last
// record (last_slot), every record while rec_log_on is set (rec_log) and, for the first record
// after a debug resume, the PC it must have (expect_pc while expect_pc_valid: the interrupted
// PC of an interrupt record, else the instruction's PC).
// Debug mode (debug_track, from the probe of store_mon): every entry of the core into debug
// mode goes to the model with the core's dpc and dcsr (ib_model_debug_halt), every resume
// (ib_model_debug_resume), and every abstract register access that the core answered without
// error (ib_model_debug_reg: a write is applied, a read compared); the debugger's TCM writes
// reach the model through the store monitor.
class ib_checker;
  localparam bit [31:0] BenchCtrlAddr = 32'h4000_0F00;
  localparam bit [31:0] BenchCyclesAddr = 32'h4000_0F04;
  localparam bit [31:0] BenchInstretAddr = 32'h4000_0F08;
  localparam bit [31:0] NmiArmAddr = 32'h4000_0F10;
  localparam bit [31:0] IrqArmAddr = 32'h4000_0F14;
  localparam bit [31:0] IrqClrAddr = 32'h4000_0F18;
  localparam bit [31:0] BenchStart = 32'd1;
  localparam bit [31:0] BenchStop = 32'd2;
  localparam bit [31:0] IrqCtrlCause = 32'h8000_000B;

  ib_tb_cfg        cfg;
  ib_store_monitor store_mon;        // the TCM writes of the retired stores (set by ib_env)
  ib_periph_agent  periph;           // the expected value of peripheral loads (set by ib_env)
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

  // Controller entries: the acknowledges not yet matched with their record, the sources
  // entered (in order), and the core's pop pulses
  int unsigned     irq_ack_id[$];
  int unsigned     irq_ack_level[$];
  int unsigned     irq_entered_id[$];
  longint unsigned irq_mret_pulses;
  bit              irq_after_pop;    // the last checked record was an mret that popped
  ib_cov_irq       cov_irq;

  // Retire slots (bit 0: slot 0, bit 1: slot 1) in which the instruction at each PC trapped
  bit [1:0]        trap_slots[bit [31:0]];
  // Architectural state of the checked records
  bit [31:0]       gpr[32];
  bit              gpr_written[32];
  bit [31:0]       last_pc;
  bit              last_slot;
  // Debug tests: the PC the next record must have, and a log of the records
  bit              expect_pc_valid;
  bit [31:0]       expect_pc;
  bit              rec_log_on;
  ib_if_pkg::ib_retire_t rec_log[$];

  // Debug mode as the model was told: the core halted, and the abstract register request in
  // flight
  bit              dbg_halted;
  bit              dbg_reg_pending;
  ib_if_pkg::ib_dbg_reg_req_t dbg_reg_req;

  // NMI requests of the program (stores to NmiArmAddr), oldest first
  longint unsigned nmi_arm_cycle[$];
  int unsigned     nmi_arm_delay[$];
  // Interrupt requests (stores to IrqArmAddr) and line clears (IrqClrAddr), oldest first
  longint unsigned irq_arm_cycle[$];
  bit [31:0]       irq_arm_value[$];
  longint unsigned irq_clr_cycle[$];
  bit [31:0]       irq_clr_value[$];

  function new(ib_tb_cfg cfg);
    this.cfg = cfg;
    store_mon = null;
    periph = null;
    trace_fd = 0;
    cov_irq = new();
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
    irq_arm_cycle.delete();
    irq_arm_value.delete();
    irq_clr_cycle.delete();
    irq_clr_value.delete();
    trap_slots.delete();
    irq_ack_id.delete();
    irq_ack_level.delete();
    irq_entered_id.delete();
    irq_mret_pulses = 0;
    irq_after_pop = 1'b0;
    foreach (gpr[i]) gpr[i] = '0;
    foreach (gpr_written[i]) gpr_written[i] = 1'b0;
    last_pc = '0;
    last_slot = 1'b0;
    expect_pc_valid = 1'b0;
    expect_pc = '0;
    rec_log_on = 1'b0;
    rec_log.delete();
    dbg_halted = 1'b0;
    dbg_reg_pending = 1'b0;
    dbg_reg_req = '0;
  endfunction

  // The premise of a directed trap test: each instruction that the program names with a
  // symbol ib_trap_slot<s>_<name> must have trapped at least once in retire slot s. Returns
  // the first one that did not, or "".
  function string trap_slot_error();
    for (int unsigned s = 0; s < 2; s++) begin
      int unsigned idx;
      bit [31:0] pc;
      idx = 0;
      while (ib_model_symbol_prefix(
        $sformatf("ib_trap_slot%0d_", s), idx, pc
      ) != 0) begin
        if (!trap_slots.exists(pc) || !trap_slots[pc][s]) begin
          return $sformatf(
            "the instruction at 0x%08x was to trap in slot %0d (%s)",
            pc,
            s,
            trap_slots.exists(
              pc
            ) ? $sformatf(
              "it trapped in slot %0d", trap_slots[pc][0] ? 0 : 1
            ) : "it never trapped"
          );
        end
        idx++;
      end
    end
    return "";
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

  function void record(ib_if_pkg::ib_retire_t r, longint unsigned cycle, int unsigned slot);
    int rc;
    longint unsigned pops_before;
    if (done) return;
    debug_track(cycle, 1'b0);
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
    last_slot = slot[0];
    if (rec_log_on) rec_log.push_back(r);
    if (expect_pc_valid) begin
      expect_pc_valid = 1'b0;
      if (r.pc != expect_pc) begin
        fail($sformatf(
             "first record after the debug resume at pc 0x%08x (%s), dpc was 0x%08x",
             r.pc,
             r.irq ? "interrupt" : "instruction",
             expect_pc
             ));
        return;
      end
    end
    if (r.irq && r.cause == IrqCtrlCause && irq_ctrl_modelled()) begin
      irqs++;
      if (irq_ack_id.size() == 0) begin
        fail($sformatf(
             "controller entry (mepc 0x%08x) at cycle %0d without an acknowledge", r.pc, cycle));
        return;
      end
      begin
        int unsigned id;
        int unsigned level;
        int unsigned trig_edge;
        int unsigned depth;
        id = irq_ack_id.pop_front();
        level = irq_ack_level.pop_front();
        irq_entered_id.push_back(id);
        ib_model_irq_info(id, trig_edge, depth);
        cov_irq.sample_entry(id, level, trig_edge[0], depth, irq_after_pop, r.pc, slot);
        irq_after_pop = 1'b0;
        rc = ib_model_irq_entry(r.pc, id, level);
        if (rc != 0)
          fail($sformatf(
               "controller entry of source %0d (mepc 0x%08x) at cycle %0d: %s",
               id,
               r.pc,
               cycle,
               "the reference model disagrees"
               ));
      end
      return;
    end
    if (r.irq) begin
      irqs++;
      irq_after_pop = 1'b0;
      if (r.cause == 32'h8000_0003 || r.cause == 32'h8000_0007) begin
        cov_irq.sample_core(32'(r.cause[4:0]), r.pc, slot);
      end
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
    send_retire_ext(r);
    ib_model_cycle(cycle);
    if (!send_periph_value(r)) return;
    pops_before = ib_model_irq_pops();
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
    irq_after_pop = ib_model_irq_pops() != pops_before;
    last_pc = r.pc;
    if (r.trap) begin
      traps++;
      trap_slots[r.pc] = trap_slots.exists(r.pc) ? (trap_slots[r.pc] | 2'(1 << slot)) :
        2'(1 << slot);
      return;
    end
    retired++;
    if (r.rd_we && (r.rd != 5'd0)) begin
      gpr[r.rd] = r.rd_wdata;
      gpr_written[r.rd] = 1'b1;
    end
    write_trace(r);
    if (win_open) begin
      win_pc.push_back(r.pc);
      win_len.push_back(r.rvc ? 2 : 4);
      win_cycle.push_back(cycle);
    end
    if (r.mem_valid && r.mem_we) begin
      if (store_mon != null) store_mon.expect_store(r.mem_addr, r.mem_be, r.mem_wdata);
      store_effect(r, cycle);
    end
  endfunction

  function bit irq_ctrl_modelled();
    return cfg.model_setting.exists("irq_ctrl") && cfg.model_setting["irq_ctrl"] != 0;
  endfunction

  // The core's acknowledge of the controller's offer: source and priority.
  function void irq_acked(int unsigned id, int unsigned level);
    irq_ack_id.push_back(id);
    irq_ack_level.push_back(level);
  endfunction

  // Debug mode of the core, for the model: a resume (halted falls) before the records of the
  // cycle (end_of_cycle 0, from record) or after them; an entry (halted rises) and the answers
  // of abstract register accesses after them (end_of_cycle 1, from check_irq_pops, which runs
  // after every cycle's records).
  function void debug_track(longint unsigned cycle, bit end_of_cycle);
    virtual ib_probe_if vif;
    ib_if_pkg::ib_dbg_reg_rsp_t rsp;
    if (store_mon == null || done || failed) return;
    vif = store_mon.vif;
    if (dbg_halted && !vif.cb.dbg_halted) begin
      dbg_halted = 1'b0;
      if (ib_model_debug_resume() != 0) begin
        fail($sformatf("resume at cycle %0d: the reference model disagrees", cycle));
        return;
      end
    end
    if (!end_of_cycle) return;
    if (!dbg_halted && vif.cb.dbg_halted) begin
      dbg_halted = 1'b1;
      if (ib_model_debug_halt(vif.cb.dbg_dpc, vif.cb.dbg_dcsr) != 0) begin
        fail($sformatf(
             "debug-mode entry at cycle %0d (dpc 0x%08x, dcsr 0x%08x): %s",
             cycle,
             vif.cb.dbg_dpc,
             vif.cb.dbg_dcsr,
             "the reference model disagrees"
             ));
        return;
      end
    end
    if (vif.cb.dbg_reg_rsp_valid && dbg_reg_pending) begin
      dbg_reg_pending = 1'b0;
      rsp = vif.cb.dbg_reg_rsp;
      if (!rsp.err && ib_model_debug_reg(
          dbg_reg_req.we,
          dbg_reg_req.is_csr,
          32'(dbg_reg_req.addr),
          dbg_reg_req.we ? dbg_reg_req.wdata : rsp.rdata
        ) != 0) begin
        fail($sformatf(
             "abstract %s of %s 0x%03x at cycle %0d: the reference model disagrees",
             dbg_reg_req.we ? "write" : "read",
             dbg_reg_req.is_csr ? "CSR" : "GPR",
             dbg_reg_req.addr,
             cycle
             ));
        return;
      end
    end
    if (vif.cb.dbg_reg_req_valid) begin
      dbg_reg_pending = 1'b1;
      dbg_reg_req = vif.cb.dbg_reg_req;
    end
  endfunction

  // After the records of a cycle: the model popped the nesting stack exactly when the core did.
  function void check_irq_pops(longint unsigned cycle);
    longint unsigned pops;
    debug_track(cycle, 1'b1);
    if (done || failed || !irq_ctrl_modelled()) return;
    pops = ib_model_irq_pops();
    if (pops != irq_mret_pulses) begin
      fail($sformatf(
           "cycle %0d: the core pulsed irq_mret %0d times, the reference model popped %0d times",
           cycle,
           irq_mret_pulses,
           pops
           ));
    end
  endfunction

  // A retired load from the peripheral window: the agent's answer is the expected value. A
  // load that retired with no read on the port fails the test. Returns 0 then.
  function bit send_periph_value(ib_if_pkg::ib_retire_t r);
    bit [31:0] data;
    if (periph == null || r.trap || !r.mem_valid || r.mem_we) return 1'b1;
    if (r.mem_addr - ib_periph_agent::WindowBase >= ib_periph_agent::WindowBytes) return 1'b1;
    if (!periph.take_read(r.mem_addr, data)) begin
      fail(
        $sformatf(
        "peripheral load at 0x%08x (pc 0x%08x) retired with no read on the port", r.mem_addr, r.pc
        ));
      return 1'b0;
    end
    ib_model_bus_word(data);
    return 1'b1;
  endfunction

  // The privilege and the CSR write of the record, once ib_retire_t carries them (fields priv,
  // csr_we, csr_addr, csr_wdata): the harness defines IB_RETIRE_PRIV_CSR then (dv/dv.mk).
  function void send_retire_ext(ib_if_pkg::ib_retire_t r);
`ifdef IB_RETIRE_PRIV_CSR
    ib_model_retire_ext(1'b1, 32'(r.priv), 1'b1, r.csr_we, 32'(r.csr_addr), r.csr_wdata);
`else
    ib_model_retire_ext(1'b0, 0, 1'b0, 1'b0, 0, 0);
`endif
  endfunction

  // Privilege printed in the trace: the record's, where it has one.
  function int unsigned trace_priv(ib_if_pkg::ib_retire_t r);
`ifdef IB_RETIRE_PRIV_CSR
    return 32'(r.priv);
`else
    return 3;
`endif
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
    end else if (word_addr == IrqArmAddr) begin
      irq_arm_cycle.push_back(cycle);
      irq_arm_value.push_back(r.mem_wdata);
    end else if (word_addr == IrqClrAddr) begin
      irq_clr_cycle.push_back(cycle);
      irq_clr_value.push_back(r.mem_wdata);
    end
  endfunction

  // One line in Spike's --log-commits format (machine mode unless the record has a privilege).
  function void write_trace(ib_if_pkg::ib_retire_t r);
    string       line;
    int unsigned priv;
    if (trace_fd == 0) return;
    priv = trace_priv(r);
    if (r.rvc) line = $sformatf("core   0: %0d 0x%08x (0x%04x)", priv, r.pc, r.raw[15:0]);
    else line = $sformatf("core   0: %0d 0x%08x (0x%08x)", priv, r.pc, r.raw);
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
