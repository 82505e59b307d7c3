// tcm_test_mixed: random AXI traffic together with random core traffic on both core data
// ports and random fetches from ITCM, all in the same small windows, so that the three
// requesters meet in the same banks and words; every access is checked in the TCM's grant
// order. Some core reads are the locked read of an AMO followed by its write; no AXI-side
// access may take the locked bank between them. Some core reads are speculative: a refused one
// may be withdrawn or replaced, as the load-store unit's execute-stage load may be.
class tcm_test_mixed extends tcm_test_base;
  int unsigned cycles;

  function new(string name, virtual tb_tcm_ctrl_if ctrl, virtual tb_tcm_axi_if axi_vif,
               virtual tb_tcm_port_if itcm_vif, virtual tb_tcm_port_if dtcm_vif);
    super.new(name, ctrl, axi_vif, itcm_vif, dtcm_vif);
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 30000;
  endfunction

  virtual function void configure();
    cfg.win_bytes = 512;
    cfg.core_req_pct = 60;
    cfg.fetch_req_pct = 50;
    cfg.core_lock_pct = 10;
    cfg.core_spec_pct = 30;
  endfunction

  virtual task body();
    int unsigned withdrawn;
    env.wait_cycles(cycles);
    withdrawn = env.core[TcmItcm].n_withdrawn + env.core[TcmDtcm].n_withdrawn;
    $display("INFO  speculative core reads withdrawn after a refusal: %0d", withdrawn);
    if (withdrawn == 0) fail_reason = "no speculative core read was withdrawn";
  endtask
endclass
