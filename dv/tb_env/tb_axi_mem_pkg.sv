// tb_axi_mem_pkg: the classes of the test bench's AXI memory agent for its unit bench
// (tb_axi_mem), from dv/env.
package tb_axi_mem_pkg;
  `include "ib_tb_cfg.sv"
  `include "ib_axi_txn.sv"
  `include "ib_agent_base.sv"
  `include "ib_mem_image.sv"
  `include "ib_axi_checker.sv"
  `include "ib_axi_mem_agent.sv"
endpackage
