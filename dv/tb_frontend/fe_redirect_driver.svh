// fe_redirect_driver: the backend side of the redirect and training ports.
//
// Instructions that decode takes enter a pipe and resolve in order 2 to 4 cycles later (at
// most two a cycle, at most one control transfer a cycle), as in execute and writeback. An
// instruction with a fetch fault traps: redirect to a random handler in the program. A control
// transfer sends a bp_update with its real outcome (from the program's oracle) and the metadata
// it carried; when its next PC differs from the predicted one it also redirects (mispredict)
// and flushes the younger instructions. An instruction that is not a control transfer but was
// predicted taken redirects to its sequential PC with a CFI_NONE update. Every redirect
// carries the predictor checkpoint of the correct path, formed as the backend forms it
// (ib_if_pkg::bp_ck_after): a mispredict the state after the instruction, any other redirect
// the state after the last instruction resolved without a flush (commit_ck). Optionally, random
// redirects of every kind to random instruction starts, some of them outside ITCM, some in
// bursts of two or three consecutive cycles; with
// rewrite_on_redirect, the program's rewritable slots change layout just before each of them
// (code written without fence.i leaves the BTB as it was; the instructions fetched before
// the redirect are flushed by it).
class fe_redirect_driver;

  typedef struct {
    ib_fe_instr_t instr;
    longint       seq;
    longint       due;
  } pipe_t;

  virtual fe_if      vif;
  fe_program         prog;
  fe_ref_predictor   refpred;
  pipe_t             pipe[$];
  logic [31:0]       call_stack[$];
  int unsigned       random_permille;    // random redirects per thousand cycles
  int unsigned       outside_percent;    // of those, to an address outside ITCM
  bit                rewrite_on_redirect;
  int unsigned       burst_percent;      // of random redirects, followed by one or two more
  int unsigned       burst_left;         // in the next cycles
  int unsigned       rewrites;
  bit                next_redirect_valid;
  ib_redirect_t      next_redirect;
  bit                next_update_valid;
  ib_bp_update_t     next_update;
  ib_bp_ck_t         commit_ck;          // predictor state after the last resolved instruction
  int unsigned       mispredicts;
  int unsigned       updates;
  int unsigned       traps;
  int unsigned       random_redirects;
  int unsigned       resolved_cfis;
  bit                active;             // fetch enabled: the backend has something to redirect
  longint            warmup_cycles;      // conditional branches counted after this cycle
  int unsigned       cond_resolved;
  int unsigned       cond_mispredicts;

  function new(virtual fe_if vif, fe_program prog, fe_ref_predictor refpred);
    this.vif = vif;
    this.prog = prog;
    this.refpred = refpred;
    random_permille = 0;
    outside_percent = 0;
    rewrite_on_redirect = 1'b0;
    burst_percent = 0;
    rewrites = 0;
    mispredicts = 0;
    updates = 0;
    traps = 0;
    random_redirects = 0;
    resolved_cfis = 0;
    warmup_cycles = 0;
    cond_resolved = 0;
    cond_mispredicts = 0;
    reset();
  endfunction

  function void reset();
    active = 1'b0;
    burst_left = 0;
    pipe.delete();
    call_stack.delete();
    next_redirect_valid = 1'b0;
    next_update_valid = 1'b0;
    next_redirect = '0;
    next_update = '0;
    commit_ck = '0;
  endfunction

  function void drive();
    vif.redirect_valid = next_redirect_valid;
    vif.redirect = next_redirect;
    vif.bp_update_valid = next_update_valid;
    vif.bp_update = next_update;
  endfunction

  // Instructions taken by decode this cycle (none when this cycle redirects: decode is flushed)
  function void accept(ib_fe_instr_t x, longint seq, longint cycle);
    pipe_t p;
    longint due;
    due = cycle + longint'($urandom_range(2, 4));
    if (pipe.size() > 0 && pipe[$].due > due) due = pipe[$].due;
    p.instr = x;
    p.seq = seq;
    p.due = due;
    pipe.push_back(p);
  endfunction

  function void redirect_to(ib_redirect_kind_e kind, logic [31:0] target, ib_bp_ck_t ck);
    next_redirect_valid = 1'b1;
    next_redirect.kind = kind;
    next_redirect.pc = target;
    next_redirect.bp_flush = (kind == REDIRECT_FENCE_I);
    next_redirect.ck = ck;
    pipe.delete();
  endfunction

  // Predictor state after a resolved instruction.
  function ib_bp_ck_t ck_after(ib_fe_instr_t x, ib_cfi_kind_e kind, bit taken);
    logic [31:0] link;
    link = x.pc + (x.rvc ? 32'd2 : 32'd4);
    return bp_ck_after(x.bp, kind, taken, link[31:1], refpred.ras_depth);
  endfunction

  // Decide the redirect and update of the next cycle.
  function void decide(longint cycle);
    int unsigned resolved;
    bit cfi_done;
    pipe_t h;
    bit is_cfi;
    ib_cfi_kind_e kind;
    bit taken;
    logic [31:0] target;
    logic [31:0] seq_pc;
    logic [31:0] predicted;
    bit mispredict;
    ib_redirect_kind_e kind_r;
    next_redirect_valid = 1'b0;
    next_redirect.bp_flush = 1'b0;
    next_update_valid = 1'b0;
    if (!active) return;
    resolved = 0;
    cfi_done = 1'b0;
    while (pipe.size() > 0 && pipe[0].due <= cycle + 1 && resolved < 2) begin
      h = pipe[0];
      if (h.instr.fault != FE_FAULT_NONE) begin
        traps++;
        refpred.other_redirect(REDIRECT_TRAP, cycle + 1);
        redirect_to(REDIRECT_TRAP, prog.random_start(), commit_ck);
        return;
      end
      prog.resolve(h.instr.pc, call_stack, is_cfi, kind, taken, target);
      seq_pc = h.instr.pc + (h.instr.rvc ? 2 : 4);
      if (!prog.sites.exists(h.instr.pc)) begin
        // not an instruction start of the program (the scoreboard reports it): resynchronize
        refpred.other_redirect(REDIRECT_TRAP, cycle + 1);
        redirect_to(REDIRECT_TRAP, prog.start, commit_ck);
        return;
      end
      predicted = h.instr.bp.taken ? h.instr.bp.target : seq_pc;
      if (is_cfi) begin
        if (cfi_done) break;
        cfi_done = 1'b1;
        resolved_cfis++;
        mispredict = (predicted != target);
        if (prog.sites[h.instr.pc].conditional && cycle >= warmup_cycles) begin
          cond_resolved++;
          if (mispredict) cond_mispredicts++;
        end
        next_update_valid = 1'b1;
        next_update.pc = h.instr.pc;
        next_update.rvc = h.instr.rvc;
        next_update.kind = kind;
        next_update.taken = taken;
        next_update.target = target;
        next_update.mispredict = mispredict;
        next_update.bp = h.instr.bp;
        updates++;
        refpred.train(h.instr.pc, kind, taken, target, cycle + 1);
        commit_ck = ck_after(h.instr, kind, taken);
        if (mispredict) begin
          mispredicts++;
          refpred.mispredict(h.seq, kind);
          redirect_to(REDIRECT_MISPREDICT, target, commit_ck);
          return;
        end
        refpred.retire(h.seq);
      end else if (h.instr.bp.taken) begin
        // predicted taken but not a control transfer
        next_update_valid = 1'b1;
        next_update.pc = h.instr.pc;
        next_update.rvc = h.instr.rvc;
        next_update.kind = CFI_NONE;
        next_update.taken = 1'b0;
        next_update.target = seq_pc;
        next_update.mispredict = 1'b1;
        next_update.bp = h.instr.bp;
        updates++;
        mispredicts++;
        refpred.train(h.instr.pc, CFI_NONE, 1'b0, seq_pc, cycle + 1);
        refpred.mispredict(h.seq, CFI_NONE);
        commit_ck = ck_after(h.instr, CFI_NONE, 1'b0);
        redirect_to(REDIRECT_MISPREDICT, seq_pc, commit_ck);
        return;
      end else begin
        commit_ck = ck_after(h.instr, CFI_NONE, 1'b0);
        refpred.retire(h.seq);
      end
      void'(pipe.pop_front());
      resolved++;
    end
    if (burst_left > 0) begin
      burst_left--;
    end else if (random_permille > 0 && $urandom_range(0, 999) < random_permille) begin
      burst_left = ($urandom_range(0, 99) < burst_percent) ? $urandom_range(1, 2) : 0;
    end else begin
      return;
    end
    begin
      random_redirects++;
      kind_r = ib_redirect_kind_e'($urandom_range(0, 2));
      refpred.other_redirect(kind_r, cycle + 1);
      if (rewrite_on_redirect) begin
        rewrites++;
        prog.rewrite_slots();
      end
      if ($urandom_range(0, 99) < outside_percent) begin
        redirect_to(kind_r, ib_pkg::MemBase + ($urandom() & 32'h000F_FFFE), commit_ck);
      end else begin
        redirect_to(kind_r, prog.random_start(), commit_ck);
      end
    end
  endfunction
endclass
