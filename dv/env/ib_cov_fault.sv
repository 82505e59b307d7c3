// ib_cov_fault: functional coverage of the fault collector at the top level, sampled at every
// core clock edge by ib_test_fault from the probe (the collector's event inputs, its
// system-register port and the injection outputs of ib_top). Cover points: the class of every
// event on each of the 14 event inputs (cg_event, cross input x class: the windowed and retire
// watchdogs are inside the collector and are covered through their register reads only), the
// AXI ID of every timeout of the data master (cg_timeout), the entries the log holds as a
// STATUS read shows them, empty to full (cg_log), and every injection kind when it is armed
// (cg_inject: memory target, AXI mode, peripheral mode). Plain crosses only (Verilator ignores
// binsof); the classes a source never sends are listed in dv/scripts/coverage_exclusions.txt
// where they are excluded.
class ib_cov_fault;
  typedef enum int {
    ClsCorr,
    ClsUnc,
    ClsFatal
  } cls_e;

  int unsigned input_idx;
  cls_e        cls;
  int unsigned tmo_id;
  typedef enum int {
    LogEmpty,
    LogOne,
    LogPartly,
    LogFull
  } log_e;
  log_e        log_state;
  int unsigned log_entries;
  int unsigned inj_target;
  int unsigned inj_axi;
  int unsigned inj_pp;

  covergroup cg_event;
    cp_input: coverpoint input_idx {
      bins itcm_fetch = {0};
      bins itcm_core = {1};
      bins itcm_axi = {2};
      bins itcm_scrub = {3};
      bins dtcm_core = {5};
      bins dtcm_axi = {6};
      bins dtcm_scrub = {7};
      bins icache = {8};
      bins dcache = {9};
      bins lsu = {10};
      bins iaxi = {11};
      bins daxi = {12};
      bins periph = {13};
    }
    cp_class: coverpoint cls {
      bins corrected = {ClsCorr}; bins uncorrected = {ClsUnc}; bins fatal = {ClsFatal};
    }
    x_input_class: cross cp_input, cp_class;
  endgroup

  covergroup cg_timeout;
    cp_id: coverpoint tmo_id {bins id[] = {[0 : 15]};}
  endgroup

  covergroup cg_log;
    cp_count: coverpoint log_state {
      bins empty = {LogEmpty};
      bins one = {LogOne};
      bins partly = {LogPartly};
      bins full = {LogFull};
    }
  endgroup

  covergroup cg_inject;
    cp_mem: coverpoint inj_target {
      bins itcm = {0};
      bins dtcm = {1};
      bins icache_data = {2};
      bins icache_tag = {3};
      bins dcache_data = {4};
      bins dcache_tag = {5};
      bins none = {8};
    }
    cp_axi: coverpoint inj_axi {
      bins none = {0};
      bins d_slverr = {1};
      bins d_decerr = {2};
      bins d_missing = {3};
      bins i_slverr = {5};
      bins i_decerr = {6};
      bins i_missing = {7};
    }
    cp_pp: coverpoint inj_pp {bins none = {0}; bins error = {1}; bins timeout = {2};}
  endgroup

  function new(int unsigned log_entries);
    this.log_entries = log_entries;
    cg_event = new();
    cg_timeout = new();
    cg_log = new();
    cg_inject = new();
  endfunction

  function void sample_event(int unsigned idx, ib_if_pkg::ib_err_event_t ev);
    if (!(ev.corrected || ev.uncorrected || ev.fatal)) return;
    input_idx = idx;
    cls = ev.fatal ? ClsFatal : ev.uncorrected ? ClsUnc : ClsCorr;
    cg_event.sample();
    if (idx == 12 && ev.src == ib_if_pkg::ERR_SRC_AXI_TIMEOUT) begin
      tmo_id = 32'(ev.id);
      cg_timeout.sample();
    end
  endfunction

  function void sample_log(int unsigned count);
    log_state = count == 0 ? LogEmpty : count == 1 ? LogOne : count >= log_entries ? LogFull :
        LogPartly;
    cg_log.sample();
  endfunction

  function void sample_inject(int unsigned target, int unsigned axi, int unsigned pp);
    inj_target = target;
    inj_axi = axi;
    inj_pp = pp;
    cg_inject.sample();
  endfunction
endclass
