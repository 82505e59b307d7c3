// ib_cov_irq: functional coverage of the interrupt entries (doc/irq.rst), one sample per entry.
//
// sample_entry() is called by the checker for every controller entry with the acknowledged
// source, its priority, its trigger and the nesting depth before the entry (from the reference
// model), whether it tail-chained (the record before it was the mret that popped the stack),
// the class of the interrupted instruction (the first one not retired, at mepc, classified as
// ib_cov_retire does) and the retire slot of the interrupt record. sample_core() covers the
// timer and software entries the same way. Plain crosses only (Verilator ignores binsof):
// the results are read from the coverage database (make coverage-report).
class ib_cov_irq;
  int unsigned          src_group;  // 0: sources 0..7, 1: 8..15, 2: 16..31, 3: 32..63
  int unsigned          prio;
  bit                   trig_is_edge;
  int unsigned          depth;
  bit                   tail;
  ib_cov_retire::cls_e  cls;
  bit                   slot;
  int unsigned          cause;      // 3, 7 or 11

  covergroup cg_source;
    cp_group: coverpoint src_group {
      bins s0_7 = {0}; bins s8_15 = {1}; bins s16_31 = {2}; bins s32_63 = {3};
    }
    cp_prio: coverpoint prio {bins p[] = {[1 : 7]};}
    cp_trigger: coverpoint trig_is_edge {bins level = {0}; bins edge_trig = {1};}
    x_source: cross cp_group, cp_prio, cp_trigger;
  endgroup

  covergroup cg_nesting;
    cp_depth: coverpoint depth {bins d[] = {[0 : 6]};}
    cp_tail: coverpoint tail {bins not_chained = {0}; bins chained = {1};}
  endgroup

  covergroup cg_interrupted;
    cp_cause: coverpoint cause {bins software = {3}; bins timer = {7}; bins external = {11};}
    cp_class: coverpoint cls {
      bins alu = {ib_cov_retire::ClsAlu};
      bins bitmanip = {ib_cov_retire::ClsBitmanip};
      bins zicond = {ib_cov_retire::ClsZicond};
      bins mul = {ib_cov_retire::ClsMul};
      bins div = {ib_cov_retire::ClsDiv};
      bins load = {ib_cov_retire::ClsLoad};
      bins store = {ib_cov_retire::ClsStore};
      bins amo = {ib_cov_retire::ClsAmo};
      bins branch = {ib_cov_retire::ClsBranch};
      bins jump = {ib_cov_retire::ClsJump};
      bins csr = {ib_cov_retire::ClsCsr};
      bins system = {ib_cov_retire::ClsSystem};
    }
    cp_slot: coverpoint slot {bins slot0 = {0}; bins slot1 = {1};}
    x_class_slot: cross cp_class, cp_slot;
  endgroup

  function new();
    cg_source = new();
    cg_nesting = new();
    cg_interrupted = new();
  endfunction

  // The class of the instruction at pc in the model's memory (the interrupted one).
  static function ib_cov_retire::cls_e class_at(bit [31:0] pc);
    int unsigned lo;
    int unsigned hi;
    bit [31:0]   raw;
    void'(ib_model_read_word({pc[31:2], 2'b00}, lo));
    void'(ib_model_read_word({pc[31:2], 2'b00} + 32'd4, hi));
    raw = pc[1] ? {hi[15:0], lo[31:16]} : lo;
    return ib_cov_retire::classify(raw, raw[1:0] != 2'b11);
  endfunction

  function void sample_entry(int unsigned id, int unsigned level, bit trig_edge,
                             int unsigned nest_depth, bit chained, bit [31:0] mepc,
                             int unsigned record_slot);
    src_group = (id < 8) ? 0 : (id < 16) ? 1 : (id < 32) ? 2 : 3;
    prio = level;
    trig_is_edge = trig_edge;
    depth = nest_depth;
    tail = chained;
    cause = 11;
    cls = class_at(mepc);
    slot = record_slot[0];
    cg_source.sample();
    cg_nesting.sample();
    cg_interrupted.sample();
  endfunction

  function void sample_core(int unsigned code, bit [31:0] mepc, int unsigned record_slot);
    cause = code;
    cls = class_at(mepc);
    slot = record_slot[0];
    cg_interrupted.sample();
  endfunction
endclass
