// tb_tcm_pkg: the classes of the TCM unit testbench, one per file.
package tb_tcm_pkg;
  import tb_tcm_types_pkg::*;

  typedef class tcm_scoreboard;
  typedef class tcm_err_checker;

  `include "tcm_log.sv"
  `include "tcm_cfg.sv"
  `include "tcm_axi_txn.sv"
  `include "tcm_mem_image.sv"
  `include "tcm_scoreboard.sv"
  `include "tcm_err_checker.sv"
  `include "tcm_port_monitor.sv"
  `include "tcm_err_injector.sv"
  `include "tcm_axi_master.sv"
  `include "tcm_core_agent.sv"
  `include "tcm_fetch_agent.sv"
  `include "tcm_env.sv"
  `include "tcm_test_base.sv"
  `include "tcm_test_axi_basic.sv"
  `include "tcm_test_axi_random.sv"
  `include "tcm_test_mixed.sv"
  `include "tcm_test_ecc.sv"
  `include "tcm_test_ecc_guard.sv"
  `include "tcm_test_ecc_addr.sv"
  `include "tcm_test_reset.sv"
  `include "tcm_test_perf.sv"

endpackage
