// ib_irq_agent: drives the interrupt sources and the NMI; set_irq() and set_nmi() change a level
// at the next edge. The interrupt test (ib_test_irq) drives the sources, the NMI test
// (ib_test_nmi) pulses the NMI.
class ib_irq_agent extends ib_agent_base;
  virtual ib_irq_if vif;
  bit [63:0]        irq_level;
  bit               nmi_level;

  function new(string name, virtual ib_irq_if vif, ib_tb_cfg cfg);
    super.new(name, cfg);
    this.vif = vif;
    irq_level = '0;
    nmi_level = 1'b0;
  endfunction

  function void set_irq(int unsigned source, bit level);
    if (source < cfg.irq_sources) irq_level[source] = level;
    vif.cb.irq <= irq_level;
  endfunction

  function void set_nmi(bit level);
    nmi_level = level;
    vif.cb.nmi <= nmi_level;
  endfunction

  task run();
    @(vif.cb);
    vif.cb.irq <= irq_level;
    vif.cb.nmi <= nmi_level;
  endtask
endclass
