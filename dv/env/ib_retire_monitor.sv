// ib_retire_monitor: samples both slots of the core's retire port (dut.u_core.retire_o) at every
// core clock edge (sample(), called by the environment) and hands each valid record, slot 0
// first, to the scoreboard and to the retire-port coverage (ib_cov_retire; ib_cov_pmp per record). A pair moves through
// the pipeline as it issued, so two records in one cycle are taken as issued together. Counts
// core clock cycles since time zero: the test bench's time base for every cycle figure. Before
// the records of a cycle it hands the sampled interrupt inputs to the reference model and the
// core's acknowledge (source and priority) and pop pulses to the scoreboard.
class ib_retire_monitor;
  virtual ib_probe_if vif;
  ib_checker          scoreboard;
  ib_cov_retire       cov;
  ib_cov_pmp          pmp_cov;
  longint unsigned    cycle;

  function new(virtual ib_probe_if vif, ib_checker scoreboard);
    this.vif = vif;
    this.scoreboard = scoreboard;
    cov = new();
    pmp_cov = new();
    cycle = 0;
  endfunction

  // Called by the environment at every core clock edge.
  function void sample ();
    ib_if_pkg::ib_retire_t [1:0] r;
    cycle++;
    ib_model_irq_lines(cycle, vif.cb.irq);
    if (!vif.cb.core_rst_n) return;
    r = vif.cb.retire;
    if (vif.cb.irq_ack) scoreboard.irq_acked(32'(vif.cb.irq_ack_id), 32'(vif.cb.irq_ack_level));
    if (vif.cb.irq_mret) scoreboard.irq_mret_pulses++;
    if (r[0].valid) scoreboard.record(r[0], cycle, 0);
    if (r[1].valid) scoreboard.record(r[1], cycle, 1);
    scoreboard.check_irq_pops(cycle);
    if (r[0].valid) cov.sample(r[0], r[1], r[1].valid);
    pmp_cov.sample(r[0]);
    pmp_cov.sample(r[1]);
  endfunction
endclass
