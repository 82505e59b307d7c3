// tb_tcm_top: unit testbench of the TCM controllers and the AXI slave, wired as in ib_top:
// the AXI slave into ITCM and DTCM, the ITCM fetch port, both core data ports, the write
// snoops and the error events on testbench interfaces. The SRAM models' mem arrays are
// reached through a backdoor per bank. The test is chosen with +test=<name>; the verdict
// line is printed as "PASS <name>_<configuration>" or "FAIL ...".
module tb_tcm_top;
  import tb_tcm_types_pkg::*;
  import tb_tcm_pkg::*;

  logic clk = 1'b0;
  always #10 clk = ~clk;

  tb_tcm_ctrl_if ctrl (.clk(clk));
  tb_tcm_axi_if axi_if (
    .clk_i(clk),
    .rst_ni(ctrl.rst_n)
  );
  tb_tcm_port_if itcm_if (
    .clk_i(clk),
    .rst_ni(ctrl.rst_n)
  );
  tb_tcm_port_if dtcm_if (
    .clk_i(clk),
    .rst_ni(ctrl.rst_n)
  );

  ib_if_pkg::ib_fetch_rsp_t unused_dtcm_fetch_rsp;
  logic                     unused_dtcm_fetch_ready;
  logic                     unused_dtcm_fetch_rsp_valid;

  // ------------------------------------------------------------------ DUT
  ib_tcm #(
    .Cfg         (Cfg),
    .Bytes       (Cfg.ItcmBytes),
    .Base        (ib_pkg::ItcmBase),
    .HasFetchPort(1'b1),
    .IsItcm      (1'b1)
  ) u_itcm (
    .clk_i            (clk),
    .rst_ni           (ctrl.rst_n),
    .core_on_i        (ctrl.rst_n),
    .init_done_o      (itcm_if.init_done),
    .fetch_req_valid_i(itcm_if.fetch_valid),
    .fetch_req_i      (itcm_if.fetch_req),
    .fetch_req_ready_o(itcm_if.fetch_ready),
    .fetch_rsp_valid_o(itcm_if.fetch_rsp_valid),
    .fetch_rsp_o      (itcm_if.fetch_rsp),
    .core_req_valid_i (itcm_if.core_valid),
    .core_req_i       (itcm_if.core_req),
    .core_req_ready_o (itcm_if.core_ready),
    .core_rsp_valid_o (itcm_if.core_rsp_valid),
    .core_rsp_o       (itcm_if.core_rsp),
    .axi_req_valid_i  (itcm_if.axi_valid),
    .axi_req_i        (itcm_if.axi_req),
    .axi_req_ready_o  (itcm_if.axi_ready),
    .axi_rsp_valid_o  (itcm_if.axi_rsp_valid),
    .axi_rsp_o        (itcm_if.axi_rsp),
    .snoop_valid_o    (itcm_if.snoop_valid),
    .snoop_addr_o     (itcm_if.snoop_addr),
    .err_event_o      (itcm_if.err_event),
    .inject_i         (itcm_if.inject),
    .inject_done_o    (itcm_if.inject_done),
    .scrub_interval_i (Cfg.TcmScrubInterval)
  );

  ib_tcm #(
    .Cfg         (Cfg),
    .Bytes       (Cfg.DtcmBytes),
    .Base        (ib_pkg::DtcmBase),
    .HasFetchPort(1'b0),
    .IsItcm      (1'b0)
  ) u_dtcm (
    .clk_i            (clk),
    .rst_ni           (ctrl.rst_n),
    .core_on_i        (ctrl.rst_n),
    .init_done_o      (dtcm_if.init_done),
    .fetch_req_valid_i(1'b0),
    .fetch_req_i      ('0),
    .fetch_req_ready_o(unused_dtcm_fetch_ready),
    .fetch_rsp_valid_o(unused_dtcm_fetch_rsp_valid),
    .fetch_rsp_o      (unused_dtcm_fetch_rsp),
    .core_req_valid_i (dtcm_if.core_valid),
    .core_req_i       (dtcm_if.core_req),
    .core_req_ready_o (dtcm_if.core_ready),
    .core_rsp_valid_o (dtcm_if.core_rsp_valid),
    .core_rsp_o       (dtcm_if.core_rsp),
    .axi_req_valid_i  (dtcm_if.axi_valid),
    .axi_req_i        (dtcm_if.axi_req),
    .axi_req_ready_o  (dtcm_if.axi_ready),
    .axi_rsp_valid_o  (dtcm_if.axi_rsp_valid),
    .axi_rsp_o        (dtcm_if.axi_rsp),
    .snoop_valid_o    (dtcm_if.snoop_valid),
    .snoop_addr_o     (dtcm_if.snoop_addr),
    .err_event_o      (dtcm_if.err_event),
    .inject_i         (dtcm_if.inject),
    .inject_done_o    (dtcm_if.inject_done),
    .scrub_interval_i (Cfg.TcmScrubInterval)
  );

  ib_axi_slave #(
    .Cfg      (Cfg),
    .axi_req_t(tb_axi_req_t),
    .axi_rsp_t(tb_axi_rsp_t)
  ) u_axi_slave (
    .clk_i           (clk),
    .rst_ni          (ctrl.rst_n),
    .axi_req_i       (axi_if.req),
    .axi_rsp_o       (axi_if.rsp),
    .itcm_req_valid_o(itcm_if.axi_valid),
    .itcm_req_o      (itcm_if.axi_req),
    .itcm_req_ready_i(itcm_if.axi_ready),
    .itcm_rsp_valid_i(itcm_if.axi_rsp_valid),
    .itcm_rsp_i      (itcm_if.axi_rsp),
    .dtcm_req_valid_o(dtcm_if.axi_valid),
    .dtcm_req_o      (dtcm_if.axi_req),
    .dtcm_req_ready_i(dtcm_if.axi_ready),
    .dtcm_rsp_valid_i(dtcm_if.axi_rsp_valid),
    .dtcm_rsp_i      (dtcm_if.axi_rsp)
  );

  // ------------------------------------------------------------------ SRAM backdoor
  // Bank b of each TCM: one ib_ram_1p behavioral model, mem[row] a 39-bit codeword.
  for (genvar b = 0; b < Banks; b++) begin : g_backdoor
    assign itcm_if.bd_rdata[b] = u_itcm.g_bank[b].u_bank.u_ram.g_model.mem[itcm_if.bd_row];
    assign dtcm_if.bd_rdata[b] = u_dtcm.g_bank[b].u_bank.u_ram.g_model.mem[dtcm_if.bd_row];
    always @(itcm_if.bd_wr_count) begin
      if (itcm_if.bd_bank == b) begin
        u_itcm.g_bank[b].u_bank.u_ram.g_model.mem[itcm_if.bd_row] = itcm_if.bd_wdata;
      end
    end
    always @(dtcm_if.bd_wr_count) begin
      if (dtcm_if.bd_bank == b) begin
        u_dtcm.g_bank[b].u_bank.u_ram.g_model.mem[dtcm_if.bd_row] = dtcm_if.bd_wdata;
      end
    end
  end

  // ------------------------------------------------------------------ write-back check
  // A correction write-back writes the corrected word of a read of its row; the row must not
  // have been written since, or the write-back would bring an older word back. Per bank, a
  // shadow keeps the data bits of the last codeword written to each row through the RAM port
  // by any other writer (initializer, core and AXI-side writes, RMW writes); every write-back
  // must write those data bits (the code is systematic: data in bits 31:0). The backdoor's
  // injected errors do not pass the RAM port, so the shadow keeps the true data.
  localparam int unsigned ItcmRows = Cfg.ItcmBytes / 4 / Banks;
  localparam int unsigned DtcmRows = Cfg.DtcmBytes / 4 / Banks;

  for (genvar b = 0; b < Banks; b++) begin : g_wb_check
    logic [31:0] itcm_shadow[ItcmRows];
    logic [31:0] dtcm_shadow[DtcmRows];
    logic        itcm_wb;
    logic        dtcm_wb;
    logic        itcm_wr;
    logic        dtcm_wr;
    logic        itcm_wb_latest;
    logic        dtcm_wb_latest;

    assign itcm_wb = u_itcm.g_bank[b].u_bank.wb_drain_i;
    assign dtcm_wb = u_dtcm.g_bank[b].u_bank.wb_drain_i;
    assign itcm_wr = u_itcm.g_bank[b].u_bank.u_ram.req_i && u_itcm.g_bank[b].u_bank.u_ram.we_i;
    assign dtcm_wr = u_dtcm.g_bank[b].u_bank.u_ram.req_i && u_dtcm.g_bank[b].u_bank.u_ram.we_i;
    assign itcm_wb_latest = u_itcm.g_bank[b].u_bank.u_ram.wdata_i[31:0] ==
        itcm_shadow[u_itcm.g_bank[b].u_bank.u_ram.addr_i];
    assign dtcm_wb_latest = u_dtcm.g_bank[b].u_bank.u_ram.wdata_i[31:0] ==
        dtcm_shadow[u_dtcm.g_bank[b].u_bank.u_ram.addr_i];

    always @(posedge clk) begin
      if (itcm_wr && !itcm_wb) begin
        itcm_shadow[u_itcm.g_bank[b].u_bank.u_ram.addr_i] <=
            u_itcm.g_bank[b].u_bank.u_ram.wdata_i[31:0];
      end
      if (dtcm_wr && !dtcm_wb) begin
        dtcm_shadow[u_dtcm.g_bank[b].u_bank.u_ram.addr_i] <=
            u_dtcm.g_bank[b].u_bank.u_ram.wdata_i[31:0];
      end
    end

    a_itcm_wb_latest :
    assert property (@(posedge clk) disable iff (!ctrl.rst_n) itcm_wb |-> itcm_wb_latest)
    else $error("tb_tcm_top: ITCM bank %0d: a write-back writes an overwritten word", b);
    a_dtcm_wb_latest :
    assert property (@(posedge clk) disable iff (!ctrl.rst_n) dtcm_wb |-> dtcm_wb_latest)
    else $error("tb_tcm_top: DTCM bank %0d: a write-back writes an overwritten word", b);
  end

  // ------------------------------------------------------------------ test
  initial begin
    string        test;
    string        name;
    tcm_test_base t;
    if (!$value$plusargs("test=%s", test)) test = "axi_basic";
    name = {test, "_", CfgName};
    ctrl.rst_n = 1'b0;
    case (test)
      "axi_basic": begin
        tcm_test_axi_basic x;
        x = new(name, ctrl, axi_if, itcm_if, dtcm_if);
        t = x;
      end
      "axi_random": begin
        tcm_test_axi_random x;
        x = new(name, ctrl, axi_if, itcm_if, dtcm_if);
        t = x;
      end
      "mixed": begin
        tcm_test_mixed x;
        x = new(name, ctrl, axi_if, itcm_if, dtcm_if);
        t = x;
      end
      "ecc": begin
        tcm_test_ecc x;
        x = new(name, ctrl, axi_if, itcm_if, dtcm_if);
        t = x;
      end
      "reset": begin
        tcm_test_reset x;
        x = new(name, ctrl, axi_if, itcm_if, dtcm_if);
        t = x;
      end
      "ecc_guard": begin
        tcm_test_ecc_guard x;
        x = new(name, ctrl, axi_if, itcm_if, dtcm_if);
        t = x;
      end
      "ecc_addr": begin
        tcm_test_ecc_addr x;
        x = new(name, ctrl, axi_if, itcm_if, dtcm_if);
        t = x;
      end
      "perf": begin
        tcm_test_perf x;
        x = new(name, ctrl, axi_if, itcm_if, dtcm_if);
        t = x;
      end
      default: begin
        $display("FAIL %s (no such test)", name);
        $finish;
      end
    endcase
    t.run();
    $finish;
  end

endmodule
