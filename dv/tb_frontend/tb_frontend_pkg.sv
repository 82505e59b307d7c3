// tb_frontend_pkg: the classes of the frontend testbench, one per file.
package tb_frontend_pkg;
  import ib_if_pkg::*;

  `include "fe_rvc_ref.svh"
  `include "fe_program.svh"
  `include "fe_itcm_model.svh"
  `include "fe_consumer.svh"
  `include "fe_ref_predictor.svh"
  `include "fe_redirect_driver.svh"
  `include "fe_scoreboard.svh"
  `include "fe_env.svh"
  `include "fe_test.svh"
  `include "fe_test_stream.svh"
  `include "fe_test_throughput.svh"
  `include "fe_test_backpressure.svh"
  `include "fe_test_ecc.svh"
  `include "fe_test_ecc_random.svh"
  `include "fe_test_outside.svh"
  `include "fe_test_icache.svh"
  `include "fe_test_icache_rate.svh"
  `include "fe_test_predictor.svh"
  `include "fe_test_predictor_nested.svh"
  `include "fe_test_predictor_random.svh"
  `include "fe_test_rewrite.svh"
endpackage
