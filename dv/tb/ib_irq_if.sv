// ib_irq_if: interrupt sources (up to 64, the configuration uses the low IrqSources) and the
// NMI, in the core clock domain, driven 100 ps after the edge; mon_cb samples them just before
// the edge, as the DUT's input registers capture them.
interface ib_irq_if (
  input logic clk_i,
  input logic rst_ni
);
  logic [63:0] irq;
  logic        nmi;

  clocking cb @(posedge clk_i);
    default input #1step output #0;
    input rst_ni;
    output irq, nmi;
  endclocking

  clocking mon_cb @(posedge clk_i);
    default input #1step;
    input irq;
  endclocking
endinterface
