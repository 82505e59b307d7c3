// ib_cov_dtcm: functional coverage of the core's DTCM data port under contention, one sample
// per core clock edge out of reset (ib_env calls sample()).
//
// Covers, in cycles in which the port requests: whether the request is a forced store-buffer
// drain (the committed head waited DrainForceWait cycles), a locked drain (a forced drain that
// was refused and keeps the port), an urgent load retry or a plain request (cp_kind); the
// DTCM arbiter's count of the port's lost cycles, up to the starved state at
// Cfg.TcmStarveLimit (cp_lost); and, at each grant, the cycles the port waited for it, 0 to 4
// (cp_wait, the bound of use case 2). It also counts the cycles of each kind, the starved
// cycles, the cycles of a request on a bank it claimed by a refusal (the arbiter gives it
// priority there) and the grants after a wait of 4, which ib_test_dma checks to prove that a
// run reached the forced drain and the core's priority after lost cycles. Results are read from the coverage database
// (verilator_coverage), as Verilator's get_coverage() returns 0.
class ib_cov_dtcm;
  typedef enum int {
    KindPlain,         // a load or an unforced drain
    KindForcedDrain,   // the forced drain presented
    KindLockedDrain,   // the forced drain kept on its port after a refusal
    KindUrgentLoad     // a load retry that gave its port to a forced drain
  } kind_e;

  virtual ib_probe_if vif;
  kind_e              kind;
  int unsigned        lost;
  int unsigned        wait_run;   // cycles the port has waited in its current run
  int unsigned        granted_wait;
  longint unsigned    n_forced;
  longint unsigned    n_locked;
  longint unsigned    n_urgent_load;
  longint unsigned    n_starved;  // request cycles with the arbiter's count at the limit
  longint unsigned    n_claimed;  // request cycles on a bank claimed by a refusal
  longint unsigned    n_wait_max; // grants after a wait of 4 cycles

  covergroup cg_port;
    cp_kind: coverpoint kind {
      bins plain = {KindPlain};
      bins forced_drain = {KindForcedDrain};
      bins locked_drain = {KindLockedDrain};
      bins urgent_load = {KindUrgentLoad};
    }
    cp_lost: coverpoint lost {bins none = {0}; bins one = {1}; bins two = {2}; bins starved = {3};}
  endgroup

  covergroup cg_grant;
    cp_wait: coverpoint granted_wait {
      bins at_once = {0}; bins w1 = {1}; bins w2 = {2}; bins w3 = {3}; bins w4 = {4};
    }
  endgroup

  function new(virtual ib_probe_if vif);
    this.vif = vif;
    kind = KindPlain;
    lost = 0;
    wait_run = 0;
    granted_wait = 0;
    n_forced = 0;
    n_locked = 0;
    n_urgent_load = 0;
    n_starved = 0;
    n_claimed = 0;
    n_wait_max = 0;
    cg_port = new();
    cg_grant = new();
  endfunction

  function void sample ();
    if (!vif.cb.core_rst_n || !vif.cb.dtcm_req_valid) begin
      wait_run = 0;
      return;
    end
    if (vif.cb.dtcm_req_urgent && vif.cb.dtcm_req_we && vif.cb.drain_lock) begin
      kind = KindLockedDrain;
      n_locked++;
    end else if (vif.cb.dtcm_req_urgent && vif.cb.dtcm_req_we && vif.cb.drain_force) begin
      kind = KindForcedDrain;
      n_forced++;
    end else if (vif.cb.dtcm_req_urgent) begin
      kind = KindUrgentLoad;
      n_urgent_load++;
    end else begin
      kind = KindPlain;
    end
    lost = vif.cb.dtcm_core_lost;
    if (lost >= vif.tcm_starve_limit) begin
      lost = vif.tcm_starve_limit;
      n_starved++;
    end
    if (vif.cb.dtcm_core_claimed) n_claimed++;
    cg_port.sample();
    if (vif.cb.dtcm_req_ready) begin
      granted_wait = wait_run;
      if (wait_run >= 4) n_wait_max++;
      cg_grant.sample();
      wait_run = 0;
    end else begin
      wait_run++;
    end
  endfunction
endclass
