// ib_cov_dcache: functional coverage of the D-cache (doc/dcache.rst), from the probes of its
// lookup stage, its MSHRs and its error-event output (ib_probe_if, dc_*). sample() is called
// at every core clock edge. Covergroups: cg_lookup, at every lookup decision of a cacheable
// request (done or retry): the operation by its outcome (hit, miss allocating an MSHR, attach
// to an MSHR's line, store merged into a line buffer, retry, answered at once), hit under
// miss (a hit or an attach while an MSHR is active) and a second miss (an allocation while the
// other MSHR is active), the victim of each allocation (none, clean, dirty), and every cbo
// kind by the line's state (absent, clean, dirty); the uncached and device loads and stores;
// cg_mshr, every cycle: the state of each MSHR (idle, refilling, installing, refill error);
// cg_err, at every event: its class by its source.
class ib_cov_dcache;
  typedef enum int {
    OutHit,
    OutMiss,
    OutAttach,
    OutMerge,
    OutRetry,
    OutAtOnce
  } outcome_e;
  typedef enum int {
    VicNone,
    VicClean,
    VicDirty
  } victim_e;
  typedef enum int {
    LineAbsent,
    LineClean,
    LineDirty
  } line_e;
  typedef enum int {
    MshrIdle,
    MshrRefill,
    MshrInstall,
    MshrError
  } mshr_e;

  virtual ib_probe_if vif;
  ib_if_pkg::ib_dc_op_e op;
  outcome_e outcome;
  int unsigned mshrs_active;
  bit hit_under_miss;
  bit second_miss;
  victim_e victim;
  line_e line_state;
  bit [1:0] uc_kind;  // 0 uncached load, 1 uncached store, 2 device load, 3 device store
  mshr_e mshr_state[2];
  int unsigned ev_class;  // 0 corrected, 1 uncorrected, 2 fatal
  ib_if_pkg::ib_err_src_e ev_src;

  covergroup cg_lookup with function sample (bit is_alloc, bit is_cbo);
    cp_op: coverpoint op {
      bins load = {ib_if_pkg::DC_LOAD};
      bins store = {ib_if_pkg::DC_STORE};
      bins lr = {ib_if_pkg::DC_LR};
      bins sc = {ib_if_pkg::DC_SC};
      bins amo = {ib_if_pkg::DC_AMO};
      bins cbo_clean = {ib_if_pkg::DC_CBO_CLEAN};
      bins cbo_flush = {ib_if_pkg::DC_CBO_FLUSH};
      bins cbo_inval = {ib_if_pkg::DC_CBO_INVAL};
    }
    cp_outcome: coverpoint outcome {
      bins hit = {OutHit};
      bins miss = {OutMiss};
      bins attach = {OutAttach};
      bins merge = {OutMerge};
      bins retry = {OutRetry};
      bins at_once = {OutAtOnce};
    }
    cp_mshrs_active: coverpoint mshrs_active {bins none = {0}; bins one = {1}; bins two = {2};}
    cp_hit_under_miss: coverpoint hit_under_miss {bins yes = {1'b1};}
    cp_second_miss: coverpoint second_miss {bins yes = {1'b1};}
    cp_victim: coverpoint victim iff (is_alloc) {
      bins none = {VicNone}; bins clean = {VicClean}; bins dirty = {VicDirty};
    }
    cp_cbo: coverpoint op iff (is_cbo) {
      bins clean = {ib_if_pkg::DC_CBO_CLEAN};
      bins flush = {ib_if_pkg::DC_CBO_FLUSH};
      bins inval = {ib_if_pkg::DC_CBO_INVAL};
    }
    cp_line: coverpoint line_state iff (is_cbo) {
      bins absent = {LineAbsent}; bins clean = {LineClean}; bins dirty = {LineDirty};
    }
    x_op_outcome: cross cp_op, cp_outcome;
    x_cbo_line: cross cp_cbo, cp_line;
  endgroup

  covergroup cg_uncached;
    cp_kind: coverpoint uc_kind {
      bins uncached_load = {0};
      bins uncached_store = {1};
      bins device_load = {2};
      bins device_store = {3};
    }
  endgroup

  covergroup cg_mshr with function sample (int unsigned m);
    cp_state: coverpoint mshr_state[m] {
      bins idle = {MshrIdle};
      bins refill = {MshrRefill};
      bins install = {MshrInstall};
      bins error = {MshrError};
    }
  endgroup

  covergroup cg_err;
    cp_class: coverpoint ev_class {bins corrected = {0}; bins uncorrected = {1}; bins fatal = {2};}
    cp_src: coverpoint ev_src {
      bins dcache = {ib_if_pkg::ERR_SRC_DCACHE};
      bins axi_read = {ib_if_pkg::ERR_SRC_AXI_READ};
      bins axi_write = {ib_if_pkg::ERR_SRC_AXI_WRITE};
    }
    x_class_src: cross cp_class, cp_src;
  endgroup

  function new(virtual ib_probe_if vif);
    this.vif = vif;
    cg_lookup = new();
    cg_uncached = new();
    cg_mshr = new();
    cg_err = new();
  endfunction

  function void sample ();
    int unsigned mshrs;
    if (!vif.cb.core_rst_n) return;
    mshrs = vif.cb.dc_mshrs;
    mshrs_active = 0;
    for (int unsigned m = 0; m < mshrs; m++) begin
      if (vif.cb.dc_mshr_active[m]) mshrs_active++;
      mshr_state[m] = !vif.cb.dc_mshr_active[m] ? MshrIdle : vif.cb.dc_mshr_err[m] ? MshrError :
          vif.cb.dc_mshr_installing[m] ? MshrInstall : MshrRefill;
      cg_mshr.sample(m);
    end
    if (vif.cb.dcache_err_event.corrected || vif.cb.dcache_err_event.uncorrected ||
        vif.cb.dcache_err_event.fatal) begin
      ev_class = vif.cb.dcache_err_event.corrected ? 0 : vif.cb.dcache_err_event.uncorrected ? 1 :
          2;
      ev_src = vif.cb.dcache_err_event.src;
      cg_err.sample();
    end
    if (!vif.cb.dc_s1_valid || !(vif.cb.dc_s1_done || vif.cb.dc_s1_retry)) return;
    op = ib_if_pkg::ib_dc_op_e'(vif.cb.dc_s1_op);
    if (vif.cb.dc_s1_pma != ib_if_pkg::PMA_CACHED) begin
      if (vif.cb.dc_s1_uc_rd || vif.cb.dc_s1_uc_wr) begin
        uc_kind = {vif.cb.dc_s1_pma == ib_if_pkg::PMA_DEVICE, vif.cb.dc_s1_uc_wr};
        cg_uncached.sample();
      end
      return;
    end
    outcome = vif.cb.dc_s1_retry ? OutRetry : vif.cb.dc_s1_alloc ? OutMiss :
        vif.cb.dc_s1_attach ? OutAttach : vif.cb.dc_s1_merge ? OutMerge :
        (vif.cb.dc_s1_hit || vif.cb.dc_s1_cbo_start) ? OutHit : OutAtOnce;
    hit_under_miss = (outcome == OutHit || outcome == OutAttach) && mshrs_active != 0;
    second_miss = outcome == OutMiss && mshrs_active != 0;
    victim = !vif.cb.dc_s1_alloc_evict ? VicNone :
        vif.cb.dc_s1_dirty[vif.cb.dc_s1_alloc_way] ? VicDirty : VicClean;
    line_state = !vif.cb.dc_s1_cbo_start ? LineAbsent :
        vif.cb.dc_s1_dirty[vif.cb.dc_s1_hit_way] ? LineDirty : LineClean;
    cg_lookup.sample(outcome == OutMiss,
                     op inside {ib_if_pkg::DC_CBO_CLEAN, ib_if_pkg::DC_CBO_FLUSH,
                                       ib_if_pkg::DC_CBO_INVAL} && outcome != OutRetry);
  endfunction
endclass
