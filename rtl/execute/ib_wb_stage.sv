// ib_wb_stage: WB stage. Retirement of both slots, register write, trap and interrupt entry,
// mret and fence.i redirects, store commit, the architectural next PC and the retire port.
//
// Retire: slots retire in order up to the first one with an exception; a trap in slot 0
// kills slot 1, a trap in slot 1 lets slot 0 retire. wfi waits here (core_sleep_o) until
// mip & mie is non-zero or an NMI is pending, then retires.
// Interrupts (and the NMI) are taken between instructions, after the instructions retiring in
// this cycle, from registered pending and enable state. mepc (mnepc for the NMI, which leaves
// mepc, mcause and mstatus alone) is the oldest instruction that did not retire: the
// excepting slot 0, else the architectural next PC. An interrupt is not
// taken in a cycle where both slots retire (no record slot left; issue stops while an
// interrupt waits, so the pipeline drains), where a retiring CSR write or mret changes the
// interrupt state, or while the memory stage holds an operation whose side effect has started
// (lsu_side_effect_i): such an operation always retires; one only waiting there is flushed.
// Interrupt controller (doc/irq.rst): its entry pulses irq_ack_o, a popping mret irq_mret_o.
// Redirect: trap vector (base, or base + 4 * cause for vectored interrupts; the NMI to base;
// the controller's handler address), mepc after mret, mnepc after mnret (the decoder gives
// mnret the mret operation; instruction bit 30 tells them apart here), the next instruction
// after fence.i and after a PMP CSR write (refetch under the new regions); every younger stage
// flushes. bp_flush: a fence.i retired (also under an interrupt taken after it).
// Memory wait: a memory operation that left the memory stage without its answer (mem_wait_i)
// waits here (wb_wait_q, a register: every stage behind holds from it); the load-store unit's
// answer (lsu_rsp_valid_i, late in the cycle) loads the slot's result, exception and access
// fields and clears the wait, and the pair retires or traps from registers in the next cycle.
// While the pair waits neither slot retires; an interrupt, NMI or halt may be taken (the
// oldest slot is mepc; the operation is abandoned by lsu_flush_o and executed again) unless
// the operation's side effect has started.
// Load-store: lsu_nonspec_o = no exception here, no trap or interrupt taken or requested now;
// lsu_commit_o = the memory operation retires; lsu_flush_o = trap or interrupt taken;
// lsu_irq_wait_o = an interrupt or NMI is held off only by a started side effect.
// Debug mode (doc/debug.rst): a halt request is taken like an interrupt but also when both
// slots retire, before interrupts; ebreak enters debug mode when dcsr asks for it; a single
// step halts when its instruction retires or after the trap it caused. dbg_enter_o gives the
// cause and dpc; a resume (dbg_resume_i, only while halted) redirects to dpc_i. A trigger
// (ib_dbg_triggers, registered beside this stage) makes its instruction not retire: a
// breakpoint exception, or a debug-mode entry at it, before every other exception.
// Latency: one cycle, more while wfi waits.
module ib_wb_stage #(
  parameter ib_pkg::ib_cfg_t Cfg = ib_pkg::IbCfgFtl,
  parameter type retire_t = ib_if_pkg::ib_retire_t
) (
  // Clock and reset
  input  logic                                clk_i,
  input  logic                                rst_ni,
  // From memory
  input  logic                                mem_advance_i,
  input  logic [1:0]                          mem_valid_i,
  input  ib_backend_pkg::ib_pipe_slot_t [1:0] mem_slot_i,
  input  ib_backend_pkg::ib_wb_mem_t          mem_access_i,    // the pair's memory access
  input  ib_backend_pkg::ib_csr_rec_t         mem_csr_rec_i,
  input  logic                                mem_wait_i,      // the memory operation waits
  input  logic                                lsu_side_effect_i, // started, cannot be undone
  input  logic                                lsu_rsp_valid_i, // answer of a waiting operation
  input  ib_if_pkg::ib_lsu_rsp_t              lsu_rsp_i,
  // First instruction accepted after reset: initial architectural next PC
  input  logic                                first_valid_i,
  input  logic [31:0]                         first_pc_i,
  // Interrupt and trap state (CSR unit, registered)
  input  logic                                irq_enabled_i,   // pending, enabled, allowed
  input  logic [4:0]                          irq_cause_i,
  input  logic                                irq_wake_i,      // mip & mie != 0
  input  logic                                nmi_pending_i,
  input  logic [31:0]                         mtvec_i,
  input  logic [31:0]                         mepc_i,
  input  logic [31:0]                         irq_vector_i,    // controller's handler address
  input  logic                                mret_pop_i,      // an mret now pops the stack
  // Debug mode
  input  ib_riscv_pkg::priv_e                 priv_i,
  input  logic                                dbg_halt_req_i,  // halt request (level)
  input  logic                                dbg_halt_on_reset_i,
  input  logic                                dbg_halted_i,
  input  logic                                dbg_step_i,      // single step in progress
  input  logic                                dbg_step_issued_i,
  input  logic                                dbg_stepie_i,
  input  logic                                dbg_ebreakm_i,
  input  logic                                dbg_ebreaku_i,
  input  logic                                dbg_resume_i,    // resume taken (halted)
  input  logic [31:0]                         dpc_i,
  input  logic                                pipe_empty_i,    // execute and memory empty
  input  logic [1:0]                          trig_exc_i,      // a trigger fires: exception
  input  logic [1:0]                          trig_dbg_i,      // a trigger fires: debug mode
  input  logic [1:0][31:0]                    trig_tval_i,
  output logic [1:0]                          trig_taken_o,    // the slot's trigger is taken
  output logic                                dbg_enter_o,
  output ib_dbg_pkg::dbg_cause_e              dbg_cause_o,
  output logic [31:0]                         dbg_epc_o,
  input  logic [31:0]                         mnepc_i,
  // Stage state
  output logic                                wb_valid_o,
  output logic                                wb_hold_o,
  output logic                                wb_wait_o,       // a memory operation waits
  output logic                                wb_flush_o,      // flush all younger stages
  output logic                                wb_serial_o,
  output logic                                irq_stop_o,      // stop issue: interrupt waits
  output ib_backend_pkg::ib_prod_t [1:0]      wb_prod_o,
  output logic [1:0][31:0]                    wb_fwd_o,
  // Register file write ports, port 1 younger
  output logic [1:0]                          rf_we_o,
  output logic [1:0][4:0]                     rf_waddr_o,
  output logic [1:0][31:0]                    rf_wdata_o,
  // CSR write, trap entry, mret and retirement count
  output logic                                csr_we_o,
  output logic [11:0]                         csr_waddr_o,
  output logic [31:0]                         csr_wdata_o,
  output logic                                trap_o,
  output logic [31:0]                         trap_cause_o,
  output logic [31:0]                         trap_epc_o,
  output logic [31:0]                         trap_tval_o,
  output logic                                mret_o,
  output logic                                mnret_o,
  output logic                                nmi_taken_o,
  output logic                                irq_ack_o,       // controller entry
  output logic                                irq_mret_o,      // popping mret retires
  output logic [1:0]                          retire_count_o,
  output ib_if_pkg::ib_bp_ck_t [1:0]          retire_bp_after_o, // per slot, with the count
  // Redirect to the frontend
  output logic                                redirect_valid_o,
  output ib_if_pkg::ib_redirect_t             redirect_o,
  // Load-store unit
  output logic                                lsu_nonspec_o,
  output logic                                lsu_commit_o,
  output logic                                lsu_flush_o,
  output logic                                lsu_irq_wait_o,  // an interrupt or NMI waits
  // Status and retire port
  output logic                                core_sleep_o,
  output retire_t [1:0]                       retire_o
);
  import ib_if_pkg::*;
  import ib_riscv_pkg::*;
  import ib_backend_pkg::*;

  localparam logic [31:0] NmiCause = 32'h8000_0000;
  localparam logic [31:0] InstrEbreak = 32'h0010_0073;
  localparam logic [15:0] InstrCEbreak = 16'h9002;
  // mnret (0x7020_0073) differs from mret (0x3020_0073) in instruction bit 30.
  localparam int unsigned MnretBit = 30;
  // PMP CSRs: pmpcfg0..15 and pmpaddr0..63, 0x3A0..0x3EF
  localparam logic [11:0] PmpCsrFirst = 12'h3A0;
  localparam logic [11:0] PmpCsrLast = 12'h3EF;

  if (Cfg.IrqSources < 1) begin : g_bad_irq_sources
    $fatal(1, "ib_wb_stage: at least one interrupt source, IrqSources is %0d", Cfg.IrqSources);
  end

  // ---------------------------------------------------------------------------------------------
  // Stage register and architectural state of this stage
  // ---------------------------------------------------------------------------------------------
  logic [1:0]          wb_valid_q;
  ib_pipe_slot_t [1:0] wb_q;
  ib_wb_mem_t          mem_access_q;
  ib_csr_rec_t         csr_rec_q;
  logic [31:0]         npc_q;         // architectural next PC
  logic                npc_valid_q;
  logic                wb_wait_q;     // the pair's memory operation has no answer yet

  // ---------------------------------------------------------------------------------------------
  // Retire, trap and interrupt decision
  // ---------------------------------------------------------------------------------------------
  logic ok0;
  logic ok1;
  logic exc0;
  logic exc1;
  logic wake;
  logic wfi_wait;
  logic irq_req;
  logic take_irq;
  logic ret0;
  logic ret1;
  logic trap0;
  logic trap1;
  logic exc_trap;
  logic mret_ret;
  logic mnret_ret;
  logic fencei_ret;
  logic pmp_wr_ret;

  // Slot records with the triggers applied: a firing trigger is an exception of its slot.
  ib_pipe_slot_t [1:0] wb_eff;
  logic [1:0]          trig_any;

  always_comb begin
    wb_eff = wb_q;
    for (int s = 0; s < 2; s++) begin
      trig_any[s] = trig_exc_i[s] || trig_dbg_i[s];
      if (trig_any[s]) begin
        wb_eff[s].exc = 1'b1;
        wb_eff[s].exc_cause = EXC_BREAKPOINT;
        wb_eff[s].exc_tval = trig_tval_i[s];
      end
    end
  end

  assign ok0 = wb_valid_q[0] && !wb_eff[0].exc;
  assign ok1 = wb_valid_q[1] && !wb_eff[1].exc;
  assign exc0 = wb_valid_q[0] && wb_eff[0].exc;
  assign exc1 = wb_valid_q[1] && wb_eff[1].exc;
  logic is_ebreak0;
  logic ebreak_halt;
  logic trig_halt0;
  logic trig_halt1;
  logic flow_change0;
  logic req_halt;
  logic step_halt;
  logic take_halt;
  logic irq_step_ok;
  logic irq_wait;

  assign wake = irq_wake_i || nmi_pending_i || dbg_halt_req_i || dbg_step_i;
  assign wfi_wait = ok0 && wb_q[0].wfi && !wake;
  // While stepping, interrupts only with dcsr.stepie; none while a halt waits or in debug mode.
  assign irq_step_ok = !dbg_step_i || dbg_stepie_i;
  assign irq_req = ((irq_enabled_i && irq_step_ok) || nmi_pending_i) && !dbg_halt_req_i &&
                   !dbg_halted_i;
  // An interrupt or NMI that only the memory operation's started side effect keeps out: the
  // load-store unit stops fence.i's D-cache walk for it (lsu_irq_wait_o).
  assign irq_wait = irq_req && npc_valid_q && !(ok0 && (wb_q[0].csr_we || wb_q[0].mret)) &&
                    !(ok0 && ok1 && !wb_wait_q);
  assign take_irq = irq_wait && !lsu_side_effect_i && !take_halt;
  assign lsu_irq_wait_o = irq_wait;
  // Debug-mode entry. mret and fence.i redirect: a halt waits until their target is the
  // architectural next PC. The halt leaves no retire record, so both slots may retire.
  assign is_ebreak0 = (wb_q[0].exc_cause == EXC_BREAKPOINT) &&
                      (wb_q[0].rvc ? (wb_q[0].raw[15:0] == InstrCEbreak) :
                       (wb_q[0].raw == InstrEbreak));
  assign trig_halt0 = wb_valid_q[0] && trig_dbg_i[0];
  assign trig_halt1 = ok0 && wb_valid_q[1] && trig_dbg_i[1];
  assign ebreak_halt = exc0 && is_ebreak0 && !trig_any[0] &&
                       ((priv_i == PRIV_M) ? dbg_ebreakm_i : dbg_ebreaku_i);
  assign flow_change0 = ok0 && (wb_q[0].mret || wb_q[0].fence_i);
  assign req_halt = dbg_halt_req_i && npc_valid_q && !lsu_side_effect_i && !flow_change0;
  // A stepped memory operation completes before the step halts.
  assign step_halt = dbg_step_i && dbg_step_issued_i && !lsu_side_effect_i && !flow_change0 &&
                     ((ok0 && !wb_wait_q) || (!wb_valid_q[0] && pipe_empty_i && npc_valid_q));
  assign take_halt = !dbg_halted_i &&
                     (trig_halt0 || trig_halt1 || ebreak_halt || req_halt || step_halt);
  assign ret0 = ok0 && !wfi_wait && !wb_wait_q;
  assign ret1 = ret0 && ok1 && !take_irq;
  assign trap0 = exc0 && !take_irq && !take_halt;
  assign trap1 = ret0 && exc1 && !take_irq && !take_halt;
  assign exc_trap = trap0 || trap1;
  assign mret_ret = ret0 && wb_q[0].mret;
  assign mnret_ret = mret_ret && wb_q[0].raw[MnretBit];
  assign fencei_ret = ret0 && wb_q[0].fence_i;
  assign pmp_wr_ret = ret0 && wb_q[0].csr_we && (csr_rec_q.addr >= PmpCsrFirst) &&
                      (csr_rec_q.addr <= PmpCsrLast);

  assign wb_flush_o = take_irq || exc_trap || mret_ret || fencei_ret || pmp_wr_ret ||
                      take_halt || dbg_resume_i;
  assign wb_hold_o = wfi_wait || wb_wait_q;
  assign wb_wait_o = wb_wait_q;
  assign wb_valid_o = |wb_valid_q;
  assign wb_serial_o = wb_valid_q[0] && wb_q[0].serial;
  assign irq_stop_o = irq_req || dbg_halt_req_i || dbg_halted_i;
  assign core_sleep_o = wfi_wait;

  // ---------------------------------------------------------------------------------------------
  // Trap entry values and redirect
  // ---------------------------------------------------------------------------------------------
  logic [31:0] irq_epc;
  logic [31:0] irq_mcause;
  logic [31:0] tvec_base;
  logic [31:0] irq_vector;

  assign irq_epc = !wb_valid_q[0] ? npc_q :
                   ((wb_eff[0].exc || wb_wait_q) ? wb_q[0].pc : wb_q[0].npc);
  assign irq_mcause = nmi_pending_i ? NmiCause : {1'b1, 26'd0, irq_cause_i};
  assign tvec_base = {mtvec_i[31:2], 2'b00};
  always_comb begin
    if (nmi_pending_i) begin
      irq_vector = tvec_base;
    end else if (irq_cause_i == IRQ_CAUSE_M_EXT) begin
      irq_vector = irq_vector_i;
    end else if (mtvec_i[1:0] == MTVEC_VECTORED) begin
      irq_vector = tvec_base + {25'd0, irq_cause_i, 2'b00};
    end else begin
      irq_vector = tvec_base;
    end
  end

  assign trap_o = (take_irq && !nmi_pending_i) || exc_trap;

  // dpc: the oldest instruction that did not retire
  always_comb begin
    if (ebreak_halt || !wb_valid_q[0]) begin
      dbg_epc_o = ebreak_halt ? wb_q[0].pc : npc_q;
    end else if (exc0 || wb_wait_q) begin
      dbg_epc_o = wb_q[0].pc;
    end else if (!wb_valid_q[1]) begin
      dbg_epc_o = wb_q[0].npc;
    end else if (exc1) begin
      dbg_epc_o = wb_q[1].pc;
    end else begin
      dbg_epc_o = wb_q[1].npc;
    end
  end

  assign dbg_enter_o = take_halt;
  assign trig_taken_o[0] = (trap0 && trig_exc_i[0]) || (take_halt && trig_halt0);
  assign trig_taken_o[1] = (trap1 && trig_exc_i[1]) || (take_halt && !trig_halt0 && trig_halt1);
  always_comb begin
    if (trig_halt0 || trig_halt1) begin
      dbg_cause_o = ib_dbg_pkg::DBG_CAUSE_TRIGGER;
    end else if (ebreak_halt) begin
      dbg_cause_o = ib_dbg_pkg::DBG_CAUSE_EBREAK;
    end else if (req_halt && dbg_halt_on_reset_i) begin
      dbg_cause_o = ib_dbg_pkg::DBG_CAUSE_RESETHALTREQ;
    end else if (req_halt) begin
      dbg_cause_o = ib_dbg_pkg::DBG_CAUSE_HALTREQ;
    end else begin
      dbg_cause_o = ib_dbg_pkg::DBG_CAUSE_STEP;
    end
  end
  assign nmi_taken_o = take_irq && nmi_pending_i;
  assign irq_ack_o = take_irq && !nmi_pending_i && (irq_cause_i == IRQ_CAUSE_M_EXT);
  assign mret_o = mret_ret && !mnret_ret;
  assign mnret_o = mnret_ret;
  assign irq_mret_o = mret_ret && !mnret_ret && mret_pop_i;

  always_comb begin
    if (take_irq) begin
      trap_cause_o = irq_mcause;
      trap_epc_o = irq_epc;
      trap_tval_o = '0;
    end else if (trap0) begin
      trap_cause_o = {27'd0, wb_eff[0].exc_cause};
      trap_epc_o = wb_q[0].pc;
      trap_tval_o = wb_eff[0].exc_tval;
    end else begin
      trap_cause_o = {27'd0, wb_eff[1].exc_cause};
      trap_epc_o = wb_q[1].pc;
      trap_tval_o = wb_eff[1].exc_tval;
    end
  end

  always_comb begin
    redirect_valid_o = wb_flush_o;
    redirect_o.bp_flush = fencei_ret;
    redirect_o.ck = '0;  // the predictor checkpoint is added by ib_backend
    if (dbg_resume_i) begin
      redirect_o.kind = REDIRECT_TRAP;
      redirect_o.pc = dpc_i;
    end else if (take_halt) begin
      redirect_o.kind = REDIRECT_TRAP;
      redirect_o.pc = dbg_epc_o;
    end else if (take_irq) begin
      redirect_o.kind = REDIRECT_TRAP;
      redirect_o.pc = irq_vector;
    end else if (exc_trap) begin
      redirect_o.kind = REDIRECT_TRAP;
      redirect_o.pc = tvec_base;
    end else if (mret_ret) begin
      redirect_o.kind = REDIRECT_TRAP;
      redirect_o.pc = mnret_ret ? mnepc_i : mepc_i;
    end else begin
      redirect_o.kind = REDIRECT_FENCE_I;
      redirect_o.pc = wb_q[0].npc;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Register file, CSR write, counters, load-store unit
  // ---------------------------------------------------------------------------------------------
  assign rf_we_o[0] = ret0 && wb_q[0].rd_we;
  assign rf_we_o[1] = ret1 && wb_q[1].rd_we;
  for (genvar s = 0; s < 2; s++) begin : g_rf
    assign rf_waddr_o[s] = wb_q[s].rd;
    assign rf_wdata_o[s] = wb_q[s].result;
    assign wb_prod_o[s].valid = wb_valid_q[s];
    assign wb_prod_o[s].rd_we = wb_q[s].rd_we;
    assign wb_prod_o[s].rd = wb_q[s].rd;
    assign wb_fwd_o[s] = wb_q[s].result;
  end

  assign csr_we_o = ret0 && wb_q[0].csr_we;
  assign csr_waddr_o = csr_rec_q.addr;
  assign csr_wdata_o = csr_rec_q.wdata;
  assign retire_count_o = {ret0 && ret1, ret0 && !ret1};
  assign retire_bp_after_o = {wb_q[1].bp_after, wb_q[0].bp_after};

  // No side effect starts while an interrupt or NMI entry is requested (irq_req: the CSR unit's
  // pending and enable registers and the debug module's registered request, early in the
  // cycle), so that an entry waits only for a side effect that started before its request. In
  // the cycle a pair retires (no entry possible then) the next operation's access does not
  // start either; the entry follows at the next boundary and abandons that operation, which
  // waits in memory or writeback and is executed again after the handler.
  // Progress: the operation is held back only in cycles with an entry requested, and each such
  // request is taken within a bounded number of cycles (nothing but a started side effect holds
  // it, issue stops meanwhile). Executed again after the handler's return, the operation
  // starts in the first cycle in which it is at its start with its preconditions met (the
  // older stores and posted writes done, which drain while the handler runs too) and no entry
  // requested. A stream of interrupts therefore keeps it back only while the program is left
  // fewer cycles between a return and the next request than the operation needs from its fetch
  // to its start; under such a stream no instruction at that place retires either, as an
  // interrupt is taken ahead of every instruction that has not retired.
  assign lsu_nonspec_o = !exc0 && !exc1 && !take_irq && !take_halt && !irq_req;
  assign lsu_commit_o = (ret0 && wb_q[0].is_lsu) || (ret1 && wb_q[1].is_lsu);
  assign lsu_flush_o = take_irq || exc_trap || take_halt;

  // ---------------------------------------------------------------------------------------------
  // Retire port
  // ---------------------------------------------------------------------------------------------
  // s: the slot record (its next PC and control flags are not reported); m: the pair's memory
  // access, whose byte enables and written data come from the load-store unit's response.
  function automatic retire_t instr_record(ib_pipe_slot_t s, logic trapped, ib_wb_mem_t m);
    retire_t     r;
    logic        accesses;
    logic        writes;
    logic        unused_slot_fields;
    unused_slot_fields = ^{s.npc, s.exc, s.is_mul, s.late, s.serial, s.csr_we, s.mret, s.wfi,
                           s.fence_i, s.bp_after};
    r = '0;
    r.valid = 1'b1;
    r.pc = s.pc;
    r.raw = s.raw;
    r.rvc = s.rvc;
    r.priv = priv_i;
    if (trapped) begin
      r.trap = 1'b1;
      r.cause = {27'd0, s.exc_cause};
      r.tval = s.exc_tval;
    end else begin
      r.rd_we = s.rd_we;
      r.rd = s.rd;
      r.rd_wdata = s.result;
      accesses = s.is_lsu && (m.op != LSU_FENCE) && (m.op != LSU_FENCE_I);
      writes = (m.op == LSU_STORE) || (m.op == LSU_AMO) ||
               ((m.op == LSU_SC) && (s.result == 32'd0));
      if (accesses) begin
        r.mem_valid = 1'b1;
        r.mem_we = writes;
        r.mem_addr = m.addr;
        r.mem_be = m.be;
        if (writes) begin
          r.mem_wdata = m.wdata;
        end
      end
    end
    return r;
  endfunction

  retire_t irq_record;

  always_comb begin
    irq_record = '0;
    irq_record.valid = 1'b1;
    irq_record.irq = 1'b1;
    irq_record.pc = irq_epc;
    irq_record.cause = irq_mcause;
    irq_record.priv = priv_i;
  end

  always_comb begin
    retire_o = '0;
    if (ret0 || trap0) begin
      retire_o[0] = instr_record(wb_eff[0], trap0, mem_access_q);
      // The CSR write of a CSR instruction (always slot 0), as the instruction formed it.
      retire_o[0].csr_we = csr_we_o;
      retire_o[0].csr_addr = csr_rec_q.addr;
      retire_o[0].csr_wdata = csr_rec_q.wdata;
    end else if (take_irq) begin
      retire_o[0] = irq_record;
    end
    if (ret1 || trap1) begin
      retire_o[1] = instr_record(wb_eff[1], trap1, mem_access_q);
    end else if (take_irq && ret0) begin
      retire_o[1] = irq_record;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------------------------
  logic [1:0]  wb_valid_d;
  logic [31:0] npc_d;
  logic        npc_valid_d;

  always_comb begin
    if (wb_flush_o) begin
      wb_valid_d = 2'b00;
    end else if (wfi_wait || wb_wait_q) begin
      wb_valid_d = wb_valid_q;
    end else if (mem_advance_i) begin
      wb_valid_d = mem_valid_i;
    end else begin
      wb_valid_d = 2'b00;
    end
  end

  always_comb begin
    npc_d = npc_q;
    npc_valid_d = npc_valid_q;
    if (take_irq || exc_trap || take_halt || dbg_resume_i) begin
      npc_d = redirect_o.pc;
    end else if (mret_ret) begin
      npc_d = mnret_ret ? mnepc_i : mepc_i;
    end else if (ret1) begin
      npc_d = wb_q[1].npc;
    end else if (ret0) begin
      npc_d = wb_q[0].npc;
    end else if (!npc_valid_q && first_valid_i) begin
      npc_d = first_pc_i;
      npc_valid_d = 1'b1;
    end
  end

  // The wait flag: set by a memory operation that arrives without its answer, cleared by the
  // answer or a flush. The answer is late in the cycle and reaches only this flop's input and
  // the enables of the answer fields below, never a stage's valid or enable.
  logic wb_wait_d;
  logic wb_answer;   // the waiting operation is answered now

  assign wb_answer = wb_wait_q && lsu_rsp_valid_i;

  always_comb begin
    if (wb_flush_o) begin
      wb_wait_d = 1'b0;
    end else if (wb_wait_q) begin
      wb_wait_d = !lsu_rsp_valid_i;
    end else begin
      wb_wait_d = mem_advance_i && mem_valid_i[0] && mem_wait_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_valid_q <= 2'b00;
      npc_q <= '0;
      npc_valid_q <= 1'b0;
      wb_wait_q <= 1'b0;
    end else begin
      wb_valid_q <= wb_valid_d;
      npc_q <= npc_d;
      npc_valid_q <= npc_valid_d;
      wb_wait_q <= wb_wait_d;
    end
  end

  // Stage register: a new pair from memory, or the answer of the waiting memory operation
  // into its slot (result, exception, and the access as performed for the retire record).
  always_ff @(posedge clk_i) begin
    if (mem_advance_i && !wfi_wait) begin
      wb_q <= mem_slot_i;
      mem_access_q <= mem_access_i;
      csr_rec_q <= mem_csr_rec_i;
    end else if (wb_answer) begin
      for (int s = 0; s < 2; s++) begin
        if (wb_q[s].is_lsu) begin
          wb_q[s].result <= lsu_rsp_i.rdata;
          if (lsu_rsp_i.exc) begin
            wb_q[s].exc <= 1'b1;
            wb_q[s].exc_cause <= lsu_rsp_i.exc_cause;
            wb_q[s].exc_tval <= lsu_rsp_i.exc_tval;
            wb_q[s].rd_we <= 1'b0;
          end
        end
      end
      mem_access_q.be <= lsu_rsp_i.be;
      mem_access_q.wdata <= lsu_rsp_i.wdata;
    end
  end

`ifndef SYNTHESIS
  a_valid_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_valid_q[1] |-> wb_valid_q[0])
  else $error("ib_wb_stage: slot 1 valid without slot 0");
  a_one_commit_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(wb_valid_q[0] && wb_q[0].is_lsu && wb_valid_q[1] && wb_q[1].is_lsu))
  else $error("ib_wb_stage: two memory operations in writeback");
  a_retire_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retire_o[1].valid |-> retire_o[0].valid)
  else $error("ib_wb_stage: retire record in slot 1 without slot 0");
  a_side_effect_no_irq :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lsu_side_effect_i |-> !take_irq && !exc_trap)
  else $error("ib_wb_stage: trap while a started side effect is in the memory stage");
  a_ack_not_pop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(irq_ack_o && irq_mret_o))
  else $error("ib_wb_stage: controller entry and popping mret in one cycle");
  a_hold_no_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wfi_wait |-> !wb_flush_o && !mem_valid_i[0])
  else $error("ib_wb_stage: wfi wait with a flush or a younger instruction");
  a_nonspec_no_halt :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lsu_side_effect_i |-> !take_halt)
  else $error("ib_wb_stage: halt while a non-speculative memory operation is in flight");
  // No side effect may start once an interrupt or NMI entry is requested.
  a_nonspec_no_irq_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) irq_req |-> !lsu_nonspec_o)
  else $error("ib_wb_stage: side effects allowed while an entry is requested");
  a_resume_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dbg_resume_i |-> !wb_valid_q[0])
  else $error("ib_wb_stage: resume with an instruction in writeback");
  // A waiting pair holds one memory operation; it neither retires nor moves, and it is
  // answered or abandoned within WaitMax cycles: the fault collector's bus and peripheral
  // timeouts (16-bit limits) end every access, and a D-cache miss makes at most a write-back
  // and a refill, each within its limit.
  a_wait_one_lsu :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_wait_q |-> wb_valid_q[0] && $onehot(
    {wb_valid_q[1] && wb_q[1].is_lsu, wb_q[0].is_lsu}
  ))
  else $error("ib_wb_stage: a waiting pair without exactly one memory operation");
  a_wait_no_retire :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wb_wait_q |-> !ret0 && !ret1 && !lsu_commit_o && !mem_advance_i)
  else $error("ib_wb_stage: retire or advance while a memory operation waits");
  a_wait_no_wfi :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_wait_q |-> !wfi_wait)
  else $error("ib_wb_stage: wfi waits beside a memory operation");

  localparam int unsigned WaitMax = 1 << 18;
  int unsigned wait_cycles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_cycles_q <= 0;
    end else if (wb_wait_q && !dbg_halted_i) begin
      wait_cycles_q <= wait_cycles_q + 1;
    end else begin
      wait_cycles_q <= 0;
    end
  end

  a_wait_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wait_cycles_q < WaitMax)
  else $error("ib_wb_stage: a memory operation waited %0d cycles", WaitMax);
  a_irq_record_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_irq |-> !(ret0 && ret1))
  else $error("ib_wb_stage: interrupt taken with both slots retiring");
`endif

endmodule
