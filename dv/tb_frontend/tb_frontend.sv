// tb_frontend: top of the frontend unit testbench. Instantiates ib_frontend in the ftl
// configuration (channel with +define+TB_FRONTEND_CHANNEL; ftl with the RAM macro models with
// +define+IB_ASAP7, suffix _asap7), its port interface and the port
// assertions, and runs the test named by +test=<name> (stream, throughput, backpressure, ecc,
// ecc_random, outside, icache, icache_rate1, icache_rate4, predictor, predictor_nested,
// predictor_random, rewrite). Prints
// "PASS frontend_<name>[_channel|_asap7]" or "FAIL ..." last.
module tb_frontend;
  import ib_if_pkg::*;
  import tb_frontend_pkg::*;

`ifdef TB_FRONTEND_CHANNEL
  localparam ib_pkg::ib_cfg_t Cfg = ib_pkg::IbCfgChannel;
  localparam string CfgSuffix = "_channel";
`elsif IB_ASAP7
  localparam ib_pkg::ib_cfg_t Cfg = ib_pkg::IbCfgFtl;
  localparam string CfgSuffix = "_asap7";  // the predictor tables in the macro models
`else
  localparam ib_pkg::ib_cfg_t Cfg = ib_pkg::IbCfgFtl;
  localparam string CfgSuffix = "";
`endif

  logic clk;
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  fe_if vif (.clk(clk));

  ib_frontend #(
    .Cfg(Cfg)
  ) u_dut (
    .clk_i             (clk),
    .rst_ni            (vif.rst_n),
    .fetch_enable_i    (vif.fetch_enable),
    .boot_addr_i       (vif.boot_addr),
    .fetch_user_i      (vif.fetch_user),
    .itcm_req_valid_o  (vif.itcm_req_valid),
    .itcm_req_o        (vif.itcm_req),
    .itcm_req_ready_i  (vif.itcm_req_ready),
    .itcm_rsp_valid_i  (vif.itcm_rsp_valid),
    .itcm_rsp_i        (vif.itcm_rsp),
    .icache_req_valid_o(vif.icache_req_valid),
    .icache_req_o      (vif.icache_req),
    .icache_req_ready_i(vif.icache_req_ready),
    .icache_rsp_valid_i(vif.icache_rsp_valid),
    .icache_rsp_i      (vif.icache_rsp),
    .icache_kill_o     (vif.icache_kill),
    .fe_valid_o        (vif.fe_valid),
    .fe_instr_o        (vif.fe_instr),
    .de_ready_i        (vif.de_ready),
    .redirect_valid_i  (vif.redirect_valid),
    .redirect_i        (vif.redirect),
    .bp_update_valid_i (vif.bp_update_valid),
    .bp_update_i       (vif.bp_update)
  );

  // Coverage of the refetch path only; no expected value comes from the design.
  assign vif.cov_refetch = u_dut.refetch_valid;

  fe_assertions #(
    .ItcmBase        (ib_pkg::ItcmBase),
    .ItcmBytes       (Cfg.ItcmBytes),
    .IqDepth         (Cfg.IqDepth),
    .RealignHalfwords(Cfg.RealignHalfwords)
  ) u_assertions (
    .vif(vif)
  );

  initial begin
    string  test_name;
    fe_env  env;
    fe_test test;
    bit     ok;
    vif.rst_n = 1'b0;
    vif.fetch_enable = 1'b0;
    vif.boot_addr = ib_pkg::ItcmBase;
    vif.fetch_user = 1'b0;
    vif.check_occupancy = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "stream";
    env = new(vif, ib_pkg::ItcmBase, Cfg.ItcmBytes, Cfg.BtbWays, Cfg.RasDepth, Cfg.GshareEntries);
    env.drive_idle();
    case (test_name)
      "stream": begin
        fe_test_stream t;
        t = new(test_name);
        test = t;
      end
      "backpressure": begin
        fe_test_backpressure t;
        t = new(test_name);
        test = t;
      end
      "ecc": begin
        fe_test_ecc t;
        t = new(test_name);
        test = t;
      end
      "outside": begin
        fe_test_outside t;
        t = new(test_name);
        test = t;
      end
      "predictor": begin
        fe_test_predictor t;
        t = new(test_name);
        test = t;
      end
      "throughput": begin
        fe_test_throughput t;
        t = new(test_name);
        test = t;
      end
      "ecc_random": begin
        fe_test_ecc_random t;
        t = new(test_name);
        test = t;
      end
      "icache": begin
        fe_test_icache t;
        t = new(test_name);
        test = t;
      end
      "icache_rate1": begin
        fe_test_icache_rate t;
        t = new(test_name, 1);
        test = t;
      end
      "icache_rate4": begin
        fe_test_icache_rate t;
        t = new(test_name, 4);
        test = t;
      end
      "predictor_nested": begin
        fe_test_predictor_nested t;
        t = new(test_name);
        test = t;
      end
      "rewrite": begin
        fe_test_rewrite t;
        t = new(test_name);
        test = t;
      end
      "predictor_random": begin
        fe_test_predictor_random t;
        t = new(test_name);
        test = t;
      end
      default: begin
        $display("ERROR frontend: unknown test %s", test_name);
        $display("FAIL frontend_%s%s", test_name, CfgSuffix);
        $finish;
      end
    endcase
    test.build(env);
    test.run(env);
    env.report();
    ok = test.passed(env);
    if (!ok) $display("ERROR frontend: the test's own criteria failed");
    $display("frontend_%s%s: %0d errors", test_name, CfgSuffix, env.total_errors());
    if (ok && env.total_errors() == 0) $display("PASS frontend_%s%s", test_name, CfgSuffix);
    else $display("FAIL frontend_%s%s", test_name, CfgSuffix);
    $finish;
  end
endmodule
