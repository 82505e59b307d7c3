// ib_axi_timeout: AXI timeout unit between a cache's AXI master and an AXI port.
//
// Read channels through ib_axi_timeout_rd; with HasWrite the write channels through
// ib_axi_timeout_wr, else the write channels are tied off (instruction master). Per
// outstanding transaction a counter with the programmed limit; on expiry the transaction is
// completed toward the cache with SLVERR and its ID quarantined until the late response. One
// error event a cycle leaves on event_o (doc/fault.rst, "AXI timeout unit").
// Latency: AR and AW one cycle, W one cycle, R and B combinational; event_o is a register.
// Handshakes: AXI4 on both sides. inj_mode_i is taken by the next address from the cache
// (inj_taken_o pulses; an AR wins over an AW of the same cycle).
module ib_axi_timeout #(
  parameter ib_pkg::ib_cfg_t Cfg = ib_pkg::IbCfgFtl,
  parameter type             req_t = logic,
  parameter type             rsp_t = logic,
  parameter type             ax_t = logic,
  parameter type             w_t = logic,
  parameter bit              HasWrite = 1'b1,
  parameter bit              Master = 1'b0,        // event master field: 1 instruction, 0 data
  localparam int unsigned    TmoW = ib_fault_pkg::TmoBits
) (
  // ---------------------------------------------------------------- clock and reset
  input  logic                     clk_i,
  input  logic                     rst_ni,
  // ---------------------------------------------------------------- cache side
  input  req_t                     slv_req_i,
  output rsp_t                     slv_rsp_o,
  // ---------------------------------------------------------------- port side
  output req_t                     mst_req_o,
  input  rsp_t                     mst_rsp_i,
  // ---------------------------------------------------------------- configuration
  input  logic [TmoW-1:0]          limit_i,       // cycles, 0 disables
  input  ib_fault_pkg::axi_inj_e   inj_mode_i,    // armed injection
  output logic                     inj_taken_o,   // the armed injection was taken
  // ---------------------------------------------------------------- events
  output ib_if_pkg::ib_err_event_t event_o
);
  import ib_if_pkg::*;
  import ib_fault_pkg::*;

  if (Cfg.AxiIdWidth > 4) begin : g_bad_id_width
    $fatal(1, "ib_axi_timeout: ib_cfg_t.AxiIdWidth must be at most 4, is %0d", Cfg.AxiIdWidth);
  end

  req_t          rd_mst_req;
  rsp_t          rd_slv_rsp;
  // The write half drives only the write channels of its bundles, and a read-only master has
  // no write half to take the injection.
  /* verilator lint_off UNUSEDSIGNAL */
  req_t          wr_mst_req;
  rsp_t          wr_slv_rsp;
  axi_inj_e      wr_inj_mode;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          rd_take;
  logic          wr_take;
  logic          rd_tmo_valid;
  ib_err_event_t rd_tmo_event;
  logic          rd_tmo_ack;
  logic          rd_oth_valid;
  ib_err_event_t rd_oth_event;
  logic          rd_oth_ack;
  logic          wr_tmo_valid;
  ib_err_event_t wr_tmo_event;
  logic          wr_tmo_ack;
  logic          wr_oth_valid;
  ib_err_event_t wr_oth_event;
  logic          wr_oth_ack;

  ib_axi_timeout_rd #(
    .Cfg  (Cfg),
    .req_t(req_t),
    .rsp_t(rsp_t),
    .ax_t (ax_t)
  ) u_rd (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .slv_req_i  (slv_req_i),
    .slv_rsp_o  (rd_slv_rsp),
    .mst_req_o  (rd_mst_req),
    .mst_rsp_i  (mst_rsp_i),
    .limit_i    (limit_i),
    .inj_mode_i (inj_mode_i),
    .take_o     (rd_take),
    .tmo_valid_o(rd_tmo_valid),
    .tmo_event_o(rd_tmo_event),
    .tmo_ack_i  (rd_tmo_ack),
    .oth_valid_o(rd_oth_valid),
    .oth_event_o(rd_oth_event),
    .oth_ack_i  (rd_oth_ack)
  );

  // An AR and an AW in the same cycle: the AR takes the injection.
  assign wr_inj_mode = rd_take ? AXI_INJ_NONE : inj_mode_i;

  if (HasWrite) begin : g_write
    ib_axi_timeout_wr #(
      .Cfg  (Cfg),
      .req_t(req_t),
      .rsp_t(rsp_t),
      .ax_t (ax_t),
      .w_t  (w_t)
    ) u_wr (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .slv_req_i  (slv_req_i),
      .slv_rsp_o  (wr_slv_rsp),
      .mst_req_o  (wr_mst_req),
      .mst_rsp_i  (mst_rsp_i),
      .limit_i    (limit_i),
      .inj_mode_i (wr_inj_mode),
      .take_o     (wr_take),
      .tmo_valid_o(wr_tmo_valid),
      .tmo_event_o(wr_tmo_event),
      .tmo_ack_i  (wr_tmo_ack),
      .oth_valid_o(wr_oth_valid),
      .oth_event_o(wr_oth_event),
      .oth_ack_i  (wr_oth_ack)
    );
  end else begin : g_no_write
    // Read-only master: nothing is ever offered on the write channels.
`ifndef SYNTHESIS
    a_no_write :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                                  !slv_req_i.aw_valid && !slv_req_i.w_valid);
`endif
    assign wr_slv_rsp = '0;
    assign wr_mst_req = '0;
    assign wr_take = 1'b0;
    assign wr_tmo_valid = 1'b0;
    assign wr_tmo_event = '0;
    assign wr_oth_valid = 1'b0;
    assign wr_oth_event = '0;
  end

  // ---------------------------------------------------------------------------------------------
  // Channel merge
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    mst_req_o = rd_mst_req;
    mst_req_o.aw = wr_mst_req.aw;
    mst_req_o.aw_valid = wr_mst_req.aw_valid;
    mst_req_o.w = wr_mst_req.w;
    mst_req_o.w_valid = wr_mst_req.w_valid;
    mst_req_o.b_ready = HasWrite ? wr_mst_req.b_ready : 1'b1;
  end

  always_comb begin
    slv_rsp_o = rd_slv_rsp;
    slv_rsp_o.aw_ready = wr_slv_rsp.aw_ready;
    slv_rsp_o.w_ready = wr_slv_rsp.w_ready;
    slv_rsp_o.b = wr_slv_rsp.b;
    slv_rsp_o.b_valid = wr_slv_rsp.b_valid;
  end

  assign inj_taken_o = (inj_mode_i != AXI_INJ_NONE) && (rd_take || wr_take);

  // ---------------------------------------------------------------------------------------------
  // Reports: timeouts first (read, write), then errors and stray responses (read, write)
  // ---------------------------------------------------------------------------------------------
  ib_err_event_t event_d;
  ib_err_event_t event_q;

  always_comb begin
    rd_tmo_ack = 1'b0;
    wr_tmo_ack = 1'b0;
    rd_oth_ack = 1'b0;
    wr_oth_ack = 1'b0;
    event_d = '0;
    if (rd_tmo_valid) begin
      rd_tmo_ack = 1'b1;
      event_d = rd_tmo_event;
    end else if (wr_tmo_valid) begin
      wr_tmo_ack = 1'b1;
      event_d = wr_tmo_event;
    end else if (rd_oth_valid) begin
      rd_oth_ack = 1'b1;
      event_d = rd_oth_event;
    end else if (wr_oth_valid) begin
      wr_oth_ack = 1'b1;
      event_d = wr_oth_event;
    end
    if (event_d.uncorrected) begin
      event_d.master = Master;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
    end else begin
      event_q <= event_d;
    end
  end

  assign event_o = event_q;

`ifndef SYNTHESIS
  // verilog_format: off  (keeps the assertions laid out by hand)
  a_one_ack : assert property (@(posedge clk_i) disable iff (!rst_ni)
                               $onehot0({rd_tmo_ack, wr_tmo_ack, rd_oth_ack, wr_oth_ack}));
  // verilog_format: on
`endif

endmodule
