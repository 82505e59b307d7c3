// ib_cov_issue: functional coverage of the issue stage's pairing decision.
//
// sample() is called at every core clock edge with the issue-stage probes (ib_probe_if). A
// decision is a cycle in which slot 0 issues. The outcome is paired (both issue), single
// (slot 1 empty) or split, with the first split reason in the order of doc/backend.rst,
// "Issue": slot 0 serializing, slot 0 issuing alone (solo), slot 1 serializing, two memory
// operations, two multiply/divide, two control transfers, a memory operation behind a slot-0
// control transfer, RAW, WAW, a slot-1 source busy in the scoreboard. The reasons are
// recomputed from the probed decode flags and register fields; the instruction classes come
// from the raw bits (ib_cov_retire::classify). A split no rule explains, and a pair the rules
// forbid by class, fail ib_test_random. Covergroups:
// cg_issue_outcome (outcome), cg_issue_paired (class of slot 0 x class of slot 1 of each pair
// that issued together, and a predicted-taken slot 0 paired with its target), cg_issue_split
// (classes and reason of each split). Plain crosses: pairs the rules forbid stay unhit and are
// excluded with their reason in dv/scripts/coverage_exclusions.txt.
class ib_cov_issue;
  typedef enum int {
    OutPaired,
    OutSingle,      // slot 1 empty
    SplitSerial0,
    SplitSolo0,
    SplitSerial1,
    SplitMem,
    SplitMulDiv,
    SplitCfi,
    SplitCfiMem,    // memory operation behind a slot-0 control transfer
    SplitRaw,
    SplitWaw,
    SplitBusy1,
    SplitOther      // no rule explains the split: the probes disagree with the rules
  } outcome_e;

  ib_cov_retire::cls_e cls0;
  ib_cov_retire::cls_e cls1;
  outcome_e            outcome;
  bit                  taken0;
  longint unsigned     decisions;
  longint unsigned     pairs;
  longint unsigned     unexplained;
  longint unsigned     forbidden;

  covergroup cg_issue_outcome;
    cp_outcome: coverpoint outcome {
      bins paired = {OutPaired};
      bins single = {OutSingle};
      bins split_serial0 = {SplitSerial0};
      bins split_solo0 = {SplitSolo0};
      bins split_serial1 = {SplitSerial1};
      bins split_mem = {SplitMem};
      bins split_muldiv = {SplitMulDiv};
      bins split_cfi = {SplitCfi};
      bins split_cfi_mem = {SplitCfiMem};
      bins split_raw = {SplitRaw};
      bins split_waw = {SplitWaw};
      bins split_busy1 = {SplitBusy1};
      bins split_unexplained = {SplitOther};
    }
  endgroup

  covergroup cg_issue_paired;
    cp_pair0: coverpoint cls0 {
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
    }
    cp_pair1: coverpoint cls1 {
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
    }
    cp_pair_taken0: coverpoint taken0 {bins not_taken = {1'b0}; bins predicted_taken = {1'b1};}
    x_paired: cross cp_pair0, cp_pair1;
  endgroup

  covergroup cg_issue_split;
    cp_split0: coverpoint cls0 {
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
      bins illegal = {ib_cov_retire::ClsOther};
    }
    cp_split1: coverpoint cls1 {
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
      bins illegal = {ib_cov_retire::ClsOther};
    }
    cp_split_reason: coverpoint outcome {
      bins serial0 = {SplitSerial0};
      bins solo0 = {SplitSolo0};
      bins serial1 = {SplitSerial1};
      bins mem = {SplitMem};
      bins muldiv = {SplitMulDiv};
      bins cfi = {SplitCfi};
      bins cfi_mem = {SplitCfiMem};
      bins raw = {SplitRaw};
      bins waw = {SplitWaw};
      bins busy1 = {SplitBusy1};
    }
    x_split: cross cp_split0, cp_split1;
  endgroup

  function new();
    cg_issue_outcome = new();
    cg_issue_paired = new();
    cg_issue_split = new();
    decisions = 0;
    pairs = 0;
    unexplained = 0;
    forbidden = 0;
  endfunction

  // A pair the pairing rules forbid, judged from the instruction classes alone: two memory
  // operations, two multiply/divide, two control transfers, a memory operation behind a
  // control transfer, a serializing instruction.
  static function bit forbidden_pair(ib_cov_retire::cls_e c0, ib_cov_retire::cls_e c1);
    bit mem0 = c0 inside {ib_cov_retire::ClsLoad, ib_cov_retire::ClsStore, ib_cov_retire::ClsAmo};
    bit mem1 = c1 inside {ib_cov_retire::ClsLoad, ib_cov_retire::ClsStore, ib_cov_retire::ClsAmo};
    bit md0 = c0 inside {ib_cov_retire::ClsMul, ib_cov_retire::ClsDiv};
    bit md1 = c1 inside {ib_cov_retire::ClsMul, ib_cov_retire::ClsDiv};
    bit cfi0 = c0 inside {ib_cov_retire::ClsBranch, ib_cov_retire::ClsJump};
    bit cfi1 = c1 inside {ib_cov_retire::ClsBranch, ib_cov_retire::ClsJump};
    bit ser0 = c0 inside {ib_cov_retire::ClsCsr, ib_cov_retire::ClsSystem, ib_cov_retire::ClsOther};
    bit ser1 = c1 inside {ib_cov_retire::ClsCsr, ib_cov_retire::ClsSystem, ib_cov_retire::ClsOther};
    return (mem0 && mem1) || (md0 && md1) || (cfi0 && cfi1) || (cfi0 && mem1) || ser0 || ser1;
  endfunction

  // First split reason of a decision whose slot 1 is valid and did not issue.
  static function outcome_e split_reason(logic [1:0] serial, logic [1:0] solo, logic [1:0] mem,
                                         logic [1:0] muldiv, logic [1:0] cfi, bit pair_raw,
                                         bit pair_waw, bit busy1);
    if (serial[0]) return SplitSerial0;
    if (solo[0]) return SplitSolo0;
    if (serial[1]) return SplitSerial1;
    if (mem[0] && mem[1]) return SplitMem;
    if (muldiv[0] && muldiv[1]) return SplitMulDiv;
    if (cfi[0] && cfi[1]) return SplitCfi;
    if (cfi[0] && mem[1]) return SplitCfiMem;
    if (pair_raw) return SplitRaw;
    if (pair_waw) return SplitWaw;
    if (busy1) return SplitBusy1;
    return SplitOther;
  endfunction

  // One core clock edge; vif.cb holds the values sampled before the edge.
  function void sample (virtual ib_probe_if vif);
    logic [1:0] valid;
    logic [1:0] issue;
    if (!vif.cb.core_rst_n) return;
    valid = vif.cb.is_valid;
    issue = vif.cb.is_issue;
    if (!issue[0]) return;
    decisions++;
    cls0 = ib_cov_retire::classify(vif.cb.is_raw[0], vif.cb.is_rvc[0]);
    cls1 = ib_cov_retire::classify(vif.cb.is_raw[1], vif.cb.is_rvc[1]);
    taken0 = vif.cb.is_taken0;
    if (!valid[1]) begin
      outcome = OutSingle;
    end else if (issue[1]) begin
      outcome = OutPaired;
      pairs++;
      if (forbidden_pair(cls0, cls1)) forbidden++;
      cg_issue_paired.sample();
    end else begin
      outcome = split_reason(
        vif.cb.is_serial,
        vif.cb.is_solo,
        vif.cb.is_mem,
        vif.cb.is_muldiv,
        vif.cb.is_cfi,
        vif.cb.is_pair_raw,
        vif.cb.is_pair_waw,
        vif.cb.is_busy[1]
      );
      if (outcome == SplitOther) unexplained++;
      else cg_issue_split.sample();
    end
    cg_issue_outcome.sample();
  endfunction

endclass
