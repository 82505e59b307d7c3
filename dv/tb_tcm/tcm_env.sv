// tcm_env: the TCM testbench environment: images, scoreboard, monitors, error checker,
// injector and agents, and the per-cycle schedule.
//
// Each cycle, after the falling edge: agents drive (time 0) and sample their handshakes
// (time 1); the monitors sample every port and response (time 2); written-back checks read
// the SRAM backdoor, and the injector flips bits (times 3 to 9); the DUT samples at the
// rising edge (time 10). While reset is low every component drops its state; the images
// forget the memory contents (the initializer rewrites every word).
class tcm_env;
  tcm_cfg                cfg;
  virtual tb_tcm_axi_if  axi_vif;
  virtual tb_tcm_port_if port_vif[2];
  tcm_mem_image          img[2];
  tcm_scoreboard         sb;
  tcm_err_checker        ec;
  tcm_port_monitor       mon[2];
  tcm_axi_master         axi;
  tcm_core_agent         core[2];
  tcm_fetch_agent        fetch;
  tcm_err_injector       inj;
  int unsigned           n_resets;

  function new(tcm_cfg cfg, virtual tb_tcm_axi_if axi_vif, virtual tb_tcm_port_if itcm_vif,
               virtual tb_tcm_port_if dtcm_vif);
    this.cfg = cfg;
    this.axi_vif = axi_vif;
    port_vif[TcmItcm] = itcm_vif;
    port_vif[TcmDtcm] = dtcm_vif;
    img[TcmItcm] = new("ITCM", TcmItcm, ib_pkg::ItcmBase, Cfg.ItcmBytes);
    img[TcmDtcm] = new("DTCM", TcmDtcm, ib_pkg::DtcmBase, Cfg.DtcmBytes);
    sb = new();
    ec = new(img[TcmItcm], img[TcmDtcm], itcm_vif, dtcm_vif);
    mon[TcmItcm] = new(itcm_vif, img[TcmItcm], sb, ec, TcmItcm, 1);
    mon[TcmDtcm] = new(dtcm_vif, img[TcmDtcm], sb, ec, TcmDtcm, 0);
    axi = new(axi_vif, cfg, sb);
    core[TcmItcm] = new(itcm_vif, cfg, TcmItcm, ib_pkg::ItcmBase);
    core[TcmDtcm] = new(dtcm_vif, cfg, TcmDtcm, ib_pkg::DtcmBase);
    fetch = new(itcm_vif, cfg, ib_pkg::ItcmBase);
    inj = new(cfg, img, port_vif, mon);
    dtcm_vif.fetch_valid = 0;
    dtcm_vif.fetch_req = '0;
    for (int t = 0; t < 2; t++) begin
      port_vif[t].bd_bank = 0;
      port_vif[t].bd_row = 0;
      port_vif[t].bd_wdata = '0;
      port_vif[t].bd_wr_count = 0;
    end
  endfunction

  function void reset_state();
    for (int t = 0; t < 2; t++) begin
      img[t].clear();
      mon[t].reset_state();
    end
    sb.reset_state();
    ec.reset_state();
  endfunction

  task monitor_loop();
    bit in_reset = 0;
    forever begin
      @(negedge axi_vif.clk_i);
      tcm_log::cycle++;
      #2;
      if (!axi_vif.rst_ni) begin
        if (!in_reset) n_resets++;
        in_reset = 1;
        reset_state();
        axi.init_cycle = 0;
        continue;
      end
      in_reset = 0;
      if (axi.init_cycle == 0 && port_vif[TcmItcm].init_done && port_vif[TcmDtcm].init_done) begin
        axi.init_cycle = tcm_log::cycle;
      end
      mon[TcmItcm].sample(tcm_log::cycle);
      mon[TcmDtcm].sample(tcm_log::cycle);
      ec.sample(tcm_log::cycle);
      ec.clean_checks(tcm_log::cycle);
      inj.maybe_inject(tcm_log::cycle);
    end
  endtask

  task start();
    fork
      axi.run();
      core[TcmItcm].run();
      core[TcmDtcm].run();
      fetch.run();
      monitor_loop();
    join_none
  endtask

  task wait_cycles(int unsigned n);
    repeat (n) @(negedge axi_vif.clk_i);
  endtask

  task wait_init();
    int unsigned n = 0;
    while (!(port_vif[TcmItcm].init_done && port_vif[TcmDtcm].init_done)) begin
      @(negedge axi_vif.clk_i);
      n++;
      if (n == 100000) begin
        tcm_log::error("init_done did not rise in 100000 cycles");
        return;
      end
    end
  endtask

  function bit idle();
    return axi.idle() && core[TcmItcm].idle() && core[TcmDtcm].idle() && fetch.idle();
  endfunction

  // Stop new traffic and wait until everything in flight is answered.
  task drain();
    int unsigned n = 0;
    cfg.axi_enable = 0;
    cfg.core_enable = '{0, 0};
    cfg.fetch_enable = 0;
    cfg.inject_pct = 0;
    while (!idle()) begin
      @(negedge axi_vif.clk_i);
      n++;
      if (n == 20000) begin
        tcm_log::error($sformatf(
                       "traffic not drained in 20000 cycles: %0d writes, %0d reads in flight",
                       axi.wr_in_flight(),
                       axi.rd_in_flight()
                       ));
        return;
      end
    end
    wait_cycles(100);
  endtask

  function void final_checks();
    tcm_log::check(sb.empty(), $sformatf(
                   "TCM-side accesses expected but never made: %0d %0d %0d %0d",
                   sb.exp_wr[0].size(),
                   sb.exp_wr[1].size(),
                   sb.exp_rd[0].size(),
                   sb.exp_rd[1].size()
                   ));
    ec.final_check();
  endfunction

  function void report();
    tcm_log::info($sformatf(
                  "core grant waits: ITCM at most %0d cycles, DTCM at most %0d cycles",
                  core[TcmItcm].max_wait,
                  core[TcmDtcm].max_wait
                  ));
    tcm_log::info($sformatf(
                  {
                    "AXI: %0d write and %0d read bursts, %0d W and %0d R beats, ",
                    "%0d unsupported, %0d outside"
                  },
                  axi.n_bursts_wr,
                  axi.n_bursts_rd,
                  axi.n_w_beats,
                  axi.n_r_beats,
                  sb.n_unsupported,
                  sb.n_decerr_bursts
                  ));
    tcm_log::info($sformatf(
                  "AXI responses: OKAY %0d EXOKAY %0d SLVERR %0d DECERR %0d",
                  sb.n_resp[0],
                  sb.n_resp[1],
                  sb.n_resp[2],
                  sb.n_resp[3]
                  ));
    for (int t = 0; t < 2; t++) begin
      tcm_log::info($sformatf(
                    {
                      "%s grants: core %0d reads %0d writes, fetch %0d, ",
                      "AXI side %0d reads %0d writes, ",
                      "core with AXI side %0d, all three %0d, AXI-side waits on a locked bank %0d"
                    },
                    img[t].name,
                    mon[t].n_core_rd,
                    mon[t].n_core_wr,
                    mon[t].n_fetch,
                    mon[t].n_axi_rd,
                    mon[t].n_axi_wr,
                    mon[t].n_core_axi,
                    mon[t].n_three_way,
                    mon[t].n_lock_axi_waits
                    ));
    end
    tcm_log::info($sformatf(
                  {
                    "errors injected: %0d single, %0d double; events %0d (%0d corrected, ",
                    "%0d uncorrected, %0d scrubber), %0d matched, %0d written back"
                  },
                  inj.n_single,
                  inj.n_double,
                  ec.n_events,
                  ec.n_corrected,
                  ec.n_uncorrected,
                  ec.n_scrub,
                  ec.n_matched,
                  ec.n_written_back
                  ));
  endfunction
endclass
