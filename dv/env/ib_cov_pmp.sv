// ib_cov_pmp: functional coverage of the PMP, the privilege of accesses and the NMI, one sample
// per retire-port record (sample(r), slot 0 first).
//
// The class keeps its own copy of the PMP registers, written from the retire port's CSR writes
// with the rules of doc/pmp.rst (W stored as W and R, bits [6:5] zero, locked bytes and
// addresses and the address below a locked TOR region unchanged), and finds for each access
// the lowest-numbered matching region. It covers (cg_pmp) the matching region's mode (or no
// match) against the access kind (fetch, load, store, AMO), the instruction's privilege and the
// outcome, and the lock bit of the matching region against the kind and the outcome (denied:
// the access fault of the kind, from the PMP or from an unmapped address); (cg_straddle)
// instructions in the upper half of a word: 32-bit ones allowed or denied at their upper
// halfword, and any denied at their first halfword; (cg_nmi) the state in which each NMI is
// taken: in M-mode or U-mode code, at the first instruction of an exception handler or of an
// interrupt handler, or right after an mret. The data privilege with mstatus.MPRV is not
// modelled here: data accesses are classed by the instruction's privilege. Misaligned accesses
// (their own fault) are not sampled.
class ib_cov_pmp;
`ifdef IB_CFG_CHANNEL
  localparam int unsigned Regions = 4;
`else
  localparam int unsigned Regions = 16;
`endif
  localparam logic [11:0] CsrPmpcfg0 = 12'h3A0;
  localparam logic [11:0] CsrPmpaddr0 = 12'h3B0;

  typedef enum int {
    KindFetch,
    KindLoad,
    KindStore,
    KindAmo
  } kind_e;
  typedef enum int {
    MatchNone,
    MatchTor,
    MatchNa4,
    MatchNapot
  } match_e;
  typedef enum int {
    NmiMachine,
    NmiUser,
    NmiExceptionEntry,
    NmiInterruptEntry,
    NmiAfterMret
  } nmi_state_e;
  typedef enum int {
    StraddleAllowed,
    StraddleDeniedLow,
    StraddleDeniedHigh
  } straddle_e;

  logic [7:0]  cfg[Regions];
  logic [31:0] addr[Regions];
  kind_e       kind;
  match_e      match;
  bit          locked;
  bit          user;
  bit          denied;
  straddle_e   straddle;
  nmi_state_e  nmi_state;
  // What the previous record was, for the NMI state.
  bit          prev_trap;
  bit          prev_irq;
  bit          prev_mret;

  covergroup cg_pmp;
    cp_kind: coverpoint kind {
      bins fetch = {KindFetch};
      bins load = {KindLoad};
      bins store = {KindStore};
      bins amo = {KindAmo};
    }
    cp_match: coverpoint match {
      bins none = {MatchNone};
      bins tor = {MatchTor};
      bins na4 = {MatchNa4};
      bins napot = {MatchNapot};
    }
    cp_priv: coverpoint user {bins machine = {1'b0}; bins user = {1'b1};}
    cp_outcome: coverpoint denied {bins allowed = {1'b0}; bins denied = {1'b1};}
    cp_locked: coverpoint locked {bins unlocked = {1'b0}; bins locked = {1'b1};}
    x_pmp: cross cp_match, cp_kind, cp_priv, cp_outcome;
    x_lock: cross cp_locked, cp_kind, cp_outcome;
  endgroup

  covergroup cg_straddle;
    cp_straddle: coverpoint straddle {
      bins allowed = {StraddleAllowed};
      bins denied_low = {StraddleDeniedLow};
      bins denied_high = {StraddleDeniedHigh};
    }
  endgroup

  covergroup cg_nmi;
    cp_state: coverpoint nmi_state {
      bins machine = {NmiMachine};
      bins user = {NmiUser};
      bins exception_entry = {NmiExceptionEntry};
      bins interrupt_entry = {NmiInterruptEntry};
      bins after_mret = {NmiAfterMret};
    }
  endgroup

  function new();
    foreach (cfg[i]) cfg[i] = '0;
    foreach (addr[i]) addr[i] = '0;
    prev_trap = 1'b0;
    prev_irq = 1'b0;
    prev_mret = 1'b0;
    cg_pmp = new();
    cg_straddle = new();
    cg_nmi = new();
  endfunction

  function bit cfg_locked(int unsigned i);
    return cfg[i][7];
  endfunction

  // A CSR write to a PMP register, with the write rules of the specification.
  function void csr_write(logic [11:0] csr, logic [31:0] value);
    if (csr >= CsrPmpcfg0 && csr < CsrPmpcfg0 + 12'(Regions / 4)) begin
      for (int unsigned b = 0; b < 4; b++) begin
        int unsigned i = 4 * int'(12'(csr - CsrPmpcfg0)) + b;
        logic [7:0] v = value[8*b+:8] & 8'h9F;
        if (!v[0]) v[1] = 1'b0;
        if (!cfg_locked(i)) cfg[i] = v;
      end
    end else if (csr >= CsrPmpaddr0 && csr < CsrPmpaddr0 + 12'(Regions)) begin
      int unsigned i = int'(12'(csr - CsrPmpaddr0));
      bit          lock_above = (i + 1 < Regions) && cfg_locked(i + 1) && cfg[i+1][4:3] == 2'd1;
      if (!cfg_locked(i) && !lock_above) addr[i] = value;
    end
  endfunction

  // Lowest-numbered region that matches the word address a; -1 for none.
  function int find(logic [31:0] a);
    for (int unsigned i = 0; i < Regions; i++) begin
      logic [31:0] lo = (i == 0) ? 32'd0 : addr[i-1];
      case (cfg[i][4:3])
        2'd1: if (a >= lo && a < addr[i]) return int'(i);
        2'd2: if (a == addr[i]) return int'(i);
        2'd3: begin
          int unsigned t = 0;
          while (t < 32 && addr[i][t]) t++;
          if (t >= 31 || ((a ^ addr[i]) >> (t + 1)) == 0) return int'(i);
        end
        default: ;
      endcase
    end
    return -1;
  endfunction

  function void sample_access(kind_e k, logic [31:0] byte_addr, bit u, bit deny);
    int m = find({2'b00, byte_addr[31:2]});
    kind = k;
    user = u;
    denied = deny;
    match = (m < 0) ? MatchNone : match_e'(int'(cfg[m][4:3]));
    locked = (m >= 0) && cfg_locked(m);
    cg_pmp.sample();
  endfunction

  function void sample (ib_if_pkg::ib_retire_t r);
    ib_cov_retire::cls_e cls;
    bit                  u;
    if (!r.valid) return;
    u = (r.priv == 2'b00);
    if (r.irq) begin
      if (r.cause == 32'h8000_0000) begin
        nmi_state = prev_trap ? NmiExceptionEntry : prev_irq ? NmiInterruptEntry :
                    prev_mret ? NmiAfterMret : u ? NmiUser : NmiMachine;
        cg_nmi.sample();
      end
      prev_trap = 1'b0;
      prev_irq = 1'b1;
      prev_mret = 1'b0;
      return;
    end
    cls = ib_cov_retire::classify(r.raw, r.rvc);
    // Fetch: the instruction's first halfword (a fetch fault reports the faulting halfword).
    if (r.trap && r.cause == 32'd1) begin
      sample_access(KindFetch, r.tval, u, 1'b1);
    end else begin
      sample_access(KindFetch, r.pc, u, 1'b0);
    end
    // An instruction in the upper half of a word: a 32-bit one crosses the boundary; one whose
    // first halfword is denied is counted whatever its length (that halfword is not known).
    if (r.pc[1] && (!r.rvc || (r.trap && r.cause == 32'd1 && r.tval == r.pc))) begin
      straddle = !(r.trap && r.cause == 32'd1) ? StraddleAllowed :
                 (r.tval == r.pc) ? StraddleDeniedLow : StraddleDeniedHigh;
      cg_straddle.sample();
    end
    if (!(r.trap && r.cause == 32'd1)) begin
      if (r.trap && r.cause == 32'd5) sample_access(KindLoad, r.tval, u, 1'b1);
      else if (r.trap && r.cause == 32'd7)
        sample_access(cls == ib_cov_retire::ClsAmo ? KindAmo : KindStore, r.tval, u, 1'b1);
      else if (!r.trap && r.mem_valid && cls == ib_cov_retire::ClsLoad)
        sample_access(KindLoad, r.mem_addr, u, 1'b0);
      else if (!r.trap && r.mem_valid && cls == ib_cov_retire::ClsStore)
        sample_access(KindStore, r.mem_addr, u, 1'b0);
      else if (!r.trap && r.mem_valid && cls == ib_cov_retire::ClsAmo)
        sample_access(KindAmo, r.mem_addr, u, 1'b0);
    end
    if (r.csr_we && !r.trap) csr_write(r.csr_addr, r.csr_wdata);
    prev_trap = r.trap;
    prev_irq = 1'b0;
    prev_mret = !r.trap && !r.rvc && (r.raw == 32'h3020_0073 || r.raw == 32'h7020_0073);
  endfunction
endclass
