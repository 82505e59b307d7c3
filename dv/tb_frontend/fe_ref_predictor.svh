// fe_ref_predictor: reference model of the predictor, limited to what the specification fixes.
//
// The specification fixes: a BTB entry holds tag, target and kind, is allocated or corrected at
// resolution, and a hit on a jump, call or return predicts taken; a return predicts the top of the
// return-address stack, pushed by predicted calls and popped by predicted returns; on a mispredict
// the stack pointer and top entry are restored from the instruction's checkpoint and the
// instruction's own effect applied (a call's new top is its link address and the entry below it is
// not restored); on any other redirect the pointer, and the top entry unless the last resolved
// instruction was a return, are restored to the state before the oldest flushed instruction
// (doc/frontend.rst, "Repair"). It leaves open the BTB index, tag width and replacement, the gshare
// hash and counter start values. So expectations are checked only when no BTB entry can have been
// evicted (no more static control transfers than BTB ways), for a site trained at least TrainDelay
// cycles before its delivery: jumps and calls predicted taken to their target, returns predicted
// taken to the model's stack top when that entry is certain, taken conditional branches to their
// trained target. The model stack restores whole snapshots; an entry becomes uncertain where the
// flushed path popped below it and pushed again, except the restored top entry, and the model stack
// drops its oldest entry past RasDepth. Programs keep the flushed window from reaching a return and
// then a call. The BTB is empty after reset and after fence.i until a taken transfer trains it: no
// instruction is predicted taken in between (checked in every test).
// After reset the gshare initialization walk (doc/frontend.rst, "Predictor tables":
// GshareEntries / 16 cycles, GshareEntries / 8 below 32 entries) predicts nothing: no
// instruction delivered before its end is predicted taken, and a site trained before its end
// is checked from TrainDelay cycles after it.
class fe_ref_predictor;

  localparam int unsigned TrainDelay = 8;

  typedef struct {
    logic [31:0] value;
    bit          certain;
  } ras_entry_t;

  typedef struct {
    ib_cfi_kind_e kind;
    logic [31:0]  target;
    bit           target_known;
    longint       cycle;
  } trained_t;

  typedef enum {
    EFFECT_NONE,
    EFFECT_PUSH,
    EFFECT_POP
  } effect_e;

  typedef struct {
    longint       seq;
    logic [31:0]  pc;
    int unsigned  len;
    effect_e      effect;
    ras_entry_t   snapshot[$];
  } record_t;

  fe_program    prog;
  int unsigned  btb_ways;
  int unsigned  ras_depth;
  trained_t     trained[logic [31:0]];
  ras_entry_t   ras[$];
  record_t      records[$];
  int unsigned  checks_jump;
  int unsigned  checks_ret;
  int unsigned  checks_branch;
  int unsigned  checks_empty;
  bit           btb_empty;     // no taken transfer trained since reset or the last fence.i
  int unsigned  walk_cycles;   // length of the initialization walk after reset
  longint       walk_end;      // first cycle after the walk
  int unsigned  checks_walk;
  int unsigned  errors;

  function new(fe_program prog, int unsigned btb_ways, int unsigned ras_depth,
               int unsigned gshare_entries);
    this.prog = prog;
    this.btb_ways = btb_ways;
    this.ras_depth = ras_depth;
    walk_cycles = (gshare_entries >= 32) ? gshare_entries / 16 : gshare_entries / 8;
    walk_end = 0;
    checks_walk = 0;
    checks_jump = 0;
    checks_ret = 0;
    checks_branch = 0;
    checks_empty = 0;
    btb_empty = 1'b1;
    errors = 0;
  endfunction

  // No BTB entry can have been evicted: the program has never held more control transfers
  // (counting those of rewritten code) than the BTB has ways.
  function bit enabled();
    return prog.cfi_ever.size() <= btb_ways;
  endfunction

  // Reset, released at the edge that ends cycle `cycle`: the walk runs from there.
  function void reset(longint cycle);
    trained.delete();
    ras.delete();
    records.delete();
    btb_empty = 1'b1;
    walk_end = cycle + longint'(walk_cycles);
  endfunction

  function void push(logic [31:0] value);
    ras.push_back('{value: value, certain: 1'b1});
    if (ras.size() > ras_depth) void'(ras.pop_front());
  endfunction

  function void pop();
    if (ras.size() > 0) void'(ras.pop_back());
  endfunction

  function void error(string msg);
    errors++;
    if (errors <= 20) $display("ERROR predictor: %s", msg);
  endfunction

  // A delivered instruction: check the prediction, then apply its speculative effect.
  function void deliver(ib_fe_instr_t x, longint seq, longint cycle);
    record_t r;
    fe_program::site_t s;
    bit is_site;
    bit is_trained;
    is_site = prog.sites.exists(x.pc);
    if (is_site) s = prog.sites[x.pc];
    is_trained = trained.exists(x.pc) && (cycle >= trained[x.pc].cycle + longint'(TrainDelay)) &&
      (cycle >= walk_end + longint'(TrainDelay));
    // The initialization walk predicts nothing.
    if (cycle < walk_end) begin
      checks_walk++;
      if (x.bp.taken) begin
        error($sformatf(
              "pc %08h predicted taken during the initialization walk (cycle %0d)", x.pc, cycle));
      end
    end
    // The BTB is empty after reset and fence.i and fills only through taken transfers.
    if (btb_empty) begin
      checks_empty++;
      if (x.bp.taken) begin
        error($sformatf(
              "pc %08h predicted taken (to %08h) with the BTB empty (cycle %0d)",
              x.pc,
              x.bp.target,
              cycle
              ));
      end
    end
    if (enabled() && is_site && is_trained && x.fault == FE_FAULT_NONE) begin
      unique case (s.kind)
        CFI_JUMP, CFI_CALL: begin
          checks_jump++;
          if (!x.bp.taken || x.bp.target != s.target) begin
            error($sformatf(
                  {
                    "trained %s at %08h: predicted taken=%0d target=%08h, expected %08h",
                    " (cycle %0d, trained in cycle %0d)"
                  },
                  s.kind.name(),
                  x.pc,
                  x.bp.taken,
                  x.bp.target,
                  s.target,
                  cycle,
                  trained[x.pc].cycle
                  ));
          end
        end
        CFI_RET: begin
          if (!x.bp.taken) begin
            checks_ret++;
            error($sformatf("trained return at %08h predicted not taken", x.pc));
          end else if (ras.size() > 0 && ras[$].certain) begin
            checks_ret++;
            if (x.bp.target != ras[$].value) begin
              error($sformatf(
                    "return at %08h predicted to %08h, return stack top %08h",
                    x.pc,
                    x.bp.target,
                    ras[$].value
                    ));
            end
          end
        end
        CFI_BRANCH: begin
          if (x.bp.taken && trained[x.pc].target_known) begin
            checks_branch++;
            if (x.bp.target != trained[x.pc].target) begin
              error($sformatf(
                    "branch at %08h predicted to %08h, trained target %08h",
                    x.pc,
                    x.bp.target,
                    trained[x.pc].target
                    ));
            end
          end
        end
        default: ;
      endcase
    end
    r.seq = seq;
    r.pc = x.pc;
    r.len = x.rvc ? 2 : 4;
    r.effect = EFFECT_NONE;
    r.snapshot = ras;
    if (is_site && x.bp.taken && s.kind == CFI_CALL) r.effect = EFFECT_PUSH;
    if (is_site && x.bp.taken && s.kind == CFI_RET) r.effect = EFFECT_POP;
    records.push_back(r);
    if (r.effect == EFFECT_PUSH) push(x.pc + r.len);
    if (r.effect == EFFECT_POP) pop();
  endfunction

  // Training sent with a bp_update of this cycle
  function void train(logic [31:0] pc, ib_cfi_kind_e kind, bit taken, logic [31:0] target,
                      longint cycle);
    trained_t t;
    if (kind == CFI_NONE) begin
      trained.delete(pc);
      return;
    end
    if (taken) btb_empty = 1'b0;
    t.kind = kind;
    t.cycle = cycle;
    t.target_known = taken;
    t.target = target;
    if (trained.exists(pc) && !taken) begin
      t.target_known = trained[pc].target_known;
      t.target = trained[pc].target;
    end
    trained[pc] = t;
  endfunction

  // The instruction seq resolved without a mispredict: its record is no longer needed.
  function void retire(longint seq);
    while (records.size() > 0 && records[0].seq <= seq) void'(records.pop_front());
  endfunction

  // The snapshot of record idx with the entries that the flushed path from idx on overwrote
  // marked uncertain; the top entry stays certain when keep_top (it is restored).
  function void restore(int idx, bit keep_top);
    int depth;
    int base;
    int top;
    ras_entry_t restored[$];
    restored = records[idx].snapshot;
    base = restored.size();
    top = keep_top ? base - 1 : base;
    depth = base;
    for (int i = idx; i < records.size(); i++) begin
      if (records[i].effect == EFFECT_PUSH) begin
        depth++;
        if (depth <= top && depth >= 1) restored[depth-1].certain = 1'b0;
        if (depth > int'(ras_depth)) begin
          foreach (restored[k]) if (k < top) restored[k].certain = 1'b0;
        end
      end else if (records[i].effect == EFFECT_POP) begin
        depth--;
        if (depth < 0) begin
          foreach (restored[k]) if (k < top) restored[k].certain = 1'b0;
          depth = 0;
        end
      end
    end
    ras = restored;
  endfunction

  // The instruction seq mispredicted: restore, mark overwritten entries, apply its own effect.
  // A call's checkpoint restores its own new top only, not the entry below it.
  function void mispredict(longint seq, ib_cfi_kind_e kind);
    int idx;
    idx = -1;
    foreach (records[i]) if (records[i].seq == seq) idx = i;
    if (idx < 0) begin
      foreach (ras[i]) ras[i].certain = 1'b0;
      records.delete();
      return;
    end
    restore(idx, kind != CFI_CALL);
    if (kind == CFI_CALL) push(records[idx].pc + records[idx].len);
    if (kind == CFI_RET) pop();
    if (kind == CFI_COROUTINE) begin
      pop();
      push(records[idx].pc + records[idx].len);
    end
    records.delete();
  endfunction

  // A redirect that is not a mispredict (trap, fence.i, test stimulus): the stack is restored to
  // its state before the oldest flushed instruction (the oldest record; none: nothing was delivered
  // past the resolved instructions), its top entry uncertain where the flushed path overwrote it
  // (the hardware restores no top entry after a return). The specification does not say whether the
  // refetch after fence.i keeps the BTB (instruction memory may have changed), so that is forgotten
  // there. fence.i invalidates every BTB entry (doc/frontend.rst, "BTB replacement"); an update
  // sent in the cycle of the fence.i redirect trains one cycle later and survives it.
  function void other_redirect(ib_redirect_kind_e kind, longint cycle);
    logic [31:0] drop[$];
    if (records.size() > 0) restore(0, 1'b0);
    records.delete();
    if (kind == REDIRECT_FENCE_I) begin
      btb_empty = 1'b1;
      foreach (trained[pc]) begin
        if (trained[pc].cycle < cycle) drop.push_back(pc);
        else if (trained[pc].target_known) btb_empty = 1'b0;
      end
      foreach (drop[i]) trained.delete(drop[i]);
    end
  endfunction
endclass
