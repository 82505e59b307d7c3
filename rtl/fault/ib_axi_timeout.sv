// ib_axi_timeout: AXI master adapter between a cache's AXI master and its AXI pins.
//
// Read channels through ib_axi_timeout_rd; with HasWrite the write channels through
// ib_axi_timeout_wr, else the write channels are tied off (instruction master). Each request
// gets a pin ID from the 16, skipping every ID a slot holds (live, quarantined or issued before
// a core reset), and each response goes back to the cache under the cache's own ID. Every
// handshake is timed (AXI_HS_TMO for AR, AW and W, limit_i for R and B); an expired
// transaction is completed toward the cache with SLVERR and logged, and an address or W beat
// not accepted in time isolates the port until software releases it. The unit runs on the
// power-on reset; core_run_i low (the core is in reset) orphans the outstanding transactions
// and masks the cache's request and the configuration inputs (doc/fault.rst, "AXI master
// adapters").
// Latency: AR, AW and W one cycle to the pins, R and B one cycle from the pins; event_o is a
// register. Handshakes: AXI4 on both sides, every pin output from a flop, no combinational
// path from a pin to the cache. inj_mode_i is taken by the next address that gets a slot
// (inj_taken_o pulses; an AR wins over an AW of the same cycle).
module ib_axi_timeout #(
  parameter ib_pkg::ib_cfg_t Cfg = ib_pkg::IbCfgFtl,
  parameter type             req_t = logic,
  parameter type             rsp_t = logic,
  parameter type             ax_t = logic,
  parameter type             w_t = logic,
  parameter type             r_t = logic,
  parameter type             b_t = logic,
  parameter bit              HasWrite = 1'b1,
  parameter bit              Master = 1'b0,        // event master field: 1 instruction, 0 data
  localparam int unsigned    TmoW = ib_fault_pkg::TmoBits
) (
  // ---------------------------------------------------------------- clock and reset
  input  logic                     clk_i,
  input  logic                     rst_ni,        // power-on reset
  input  logic                     core_run_i,    // 0: the cache is in reset (a flop)
  // ---------------------------------------------------------------- cache side
  input  req_t                     slv_req_i,
  output rsp_t                     slv_rsp_o,
  // ---------------------------------------------------------------- port side
  output req_t                     mst_req_o,
  input  rsp_t                     mst_rsp_i,
  // ---------------------------------------------------------------- configuration
  input  logic [TmoW-1:0]          limit_i,       // response limit, cycles, 0 disables
  input  ib_fault_pkg::axi_mst_ctrl_t   ctrl_i,   // handshake limit, releases, clear
  output ib_fault_pkg::axi_mst_status_t status_o, // isolation, quarantine, late count
  input  ib_fault_pkg::axi_inj_e   inj_mode_i,    // armed injection
  output logic                     inj_taken_o,   // the armed injection was taken
  // ---------------------------------------------------------------- events
  output ib_if_pkg::ib_err_event_t event_o
);
  import ib_if_pkg::*;
  import ib_fault_pkg::*;

  localparam int unsigned IdW = Cfg.AxiIdWidth;
  localparam int unsigned Ids = 2 ** IdW;

  if (Cfg.AxiIdWidth != 4) begin : g_bad_id_width
    $fatal(1, "ib_axi_timeout: ib_cfg_t.AxiIdWidth must be 4, is %0d", Cfg.AxiIdWidth);
  end

  // ---------------------------------------------------------------------------------------------
  // Core reset: core_run_i is a flop of the power-on domain that falls at the edge on which the
  // core's flops are cleared and rises at the edge of their release. The cache's request and
  // the collector's registers (limits, pulses, injection) come from core-reset flops; they are
  // masked here before any register, to idle and to the registers' reset values, so the edge
  // that clears them is the last that samples them and no clear reaches a register.
  // ---------------------------------------------------------------------------------------------
  logic          core_rst;       // the cache is in reset
  req_t          slv_req;        // the cache's request, masked
  logic [TmoW-1:0] limit;
  axi_mst_ctrl_t ctrl;
  axi_inj_e      inj_mode;

  assign core_rst = !core_run_i;

  always_comb begin
    slv_req = slv_req_i;
    limit = limit_i;
    ctrl = ctrl_i;
    inj_mode = inj_mode_i;
    if (core_rst) begin
      slv_req = '0;
      limit = AxiTmoReset;
      ctrl = '0;
      ctrl.hs_limit = AxiHsTmoReset;
      inj_mode = AXI_INJ_NONE;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Pin IDs: a request keeps the cache's own ID while that ID is free at the pins; otherwise
  // the read half takes the lowest free ID and the write half the highest free one other than
  // the read half's. A slot holds its ID (busy) from the address until the response is done,
  // so a quarantined ID, or one whose response after a core reset is still due, is skipped.
  // ---------------------------------------------------------------------------------------------
  logic [Ids-1:0] rd_busy;
  logic [Ids-1:0] wr_busy;
  logic [Ids-1:0] rd_quar;
  logic [Ids-1:0] wr_quar;
  logic [Ids-1:0] id_free;
  logic [Ids-1:0] wr_free;
  logic [IdW-1:0] rd_id;
  logic           rd_id_avail;
  // A read-only master has no write half to take them.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [IdW-1:0] wr_id;
  logic           wr_id_avail;
  /* verilator lint_on UNUSEDSIGNAL */

  assign id_free = ~(rd_busy | wr_busy);

  always_comb begin
    rd_id = '0;
    rd_id_avail = 1'b0;
    for (int i = Ids - 1; i >= 0; i--) begin
      if (id_free[i]) begin
        rd_id = IdW'(i);
        rd_id_avail = 1'b1;
      end
    end
    if (id_free[slv_req.ar.id]) begin
      rd_id = slv_req.ar.id;
    end
  end

  always_comb begin
    wr_free = id_free;
    if (slv_req.ar_valid) wr_free[rd_id] = 1'b0;
    wr_id = '0;
    wr_id_avail = 1'b0;
    for (int i = 0; i < Ids; i++) begin
      if (wr_free[i]) begin
        wr_id = IdW'(i);
        wr_id_avail = 1'b1;
      end
    end
    if (wr_free[slv_req.aw.id]) begin
      wr_id = slv_req.aw.id;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Isolation and the late-response count
  // ---------------------------------------------------------------------------------------------
  logic        iso_q;
  logic        rd_iso_set;
  logic        wr_iso_set;
  logic        rd_held;
  logic        wr_held;
  logic        rd_late;
  logic        wr_late;
  logic [15:0] late_q;
  logic [1:0]  late_inc;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iso_q <= 1'b0;
    end else if (rd_iso_set || wr_iso_set) begin
      iso_q <= 1'b1;
    end else if (ctrl.iso_release) begin
      iso_q <= 1'b0;
    end
  end

  assign late_inc = {1'b0, rd_late} + {1'b0, wr_late};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_q <= '0;
    end else if (ctrl.late_clear) begin
      late_q <= '0;
    end else if (late_inc != '0) begin
      late_q <= (late_q >= 16'hFFFE) ? 16'hFFFF : late_q + 16'(late_inc);
    end
  end

  assign status_o.iso = iso_q;
  assign status_o.held = rd_held || wr_held;
  assign status_o.quar = 16'(rd_quar | wr_quar);
  assign status_o.late = late_q;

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
    .ax_t (ax_t),
    .r_t  (r_t)
  ) u_rd (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .core_rst_i  (core_rst),
    .slv_req_i   (slv_req),
    .slv_rsp_o   (rd_slv_rsp),
    .mst_req_o   (rd_mst_req),
    .mst_rsp_i   (mst_rsp_i),
    .id_avail_i  (rd_id_avail),
    .id_alloc_i  (rd_id),
    .id_busy_o   (rd_busy),
    .id_quar_o   (rd_quar),
    .id_release_i(ctrl.quar_release),
    .rsp_limit_i (limit),
    .hs_limit_i  (ctrl.hs_limit),
    .inj_mode_i  (inj_mode),
    .take_o      (rd_take),
    .isolated_i  (iso_q),
    .iso_set_o   (rd_iso_set),
    .held_o      (rd_held),
    .late_o      (rd_late),
    .tmo_valid_o (rd_tmo_valid),
    .tmo_event_o (rd_tmo_event),
    .tmo_ack_i   (rd_tmo_ack),
    .oth_valid_o (rd_oth_valid),
    .oth_event_o (rd_oth_event),
    .oth_ack_i   (rd_oth_ack)
  );

  // An AR and an AW in the same cycle: the AR takes the injection.
  assign wr_inj_mode = rd_take ? AXI_INJ_NONE : inj_mode;

  if (HasWrite) begin : g_write
    ib_axi_timeout_wr #(
      .Cfg  (Cfg),
      .req_t(req_t),
      .rsp_t(rsp_t),
      .ax_t (ax_t),
      .w_t  (w_t),
      .b_t  (b_t)
    ) u_wr (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .core_rst_i  (core_rst),
      .slv_req_i   (slv_req),
      .slv_rsp_o   (wr_slv_rsp),
      .mst_req_o   (wr_mst_req),
      .mst_rsp_i   (mst_rsp_i),
      .id_avail_i  (wr_id_avail),
      .id_alloc_i  (wr_id),
      .id_busy_o   (wr_busy),
      .id_quar_o   (wr_quar),
      .id_release_i(ctrl.quar_release),
      .rsp_limit_i (limit),
      .hs_limit_i  (ctrl.hs_limit),
      .inj_mode_i  (wr_inj_mode),
      .take_o      (wr_take),
      .isolated_i  (iso_q),
      .iso_set_o   (wr_iso_set),
      .held_o      (wr_held),
      .late_o      (wr_late),
      .tmo_valid_o (wr_tmo_valid),
      .tmo_event_o (wr_tmo_event),
      .tmo_ack_i   (wr_tmo_ack),
      .oth_valid_o (wr_oth_valid),
      .oth_event_o (wr_oth_event),
      .oth_ack_i   (wr_oth_ack)
    );
  end else begin : g_no_write
    // Read-only master: nothing is ever offered on the write channels.
`ifndef SYNTHESIS
    a_no_write :
    assert property (@(posedge clk_i) disable iff (!rst_ni || core_rst)
                                  !slv_req.aw_valid && !slv_req.w_valid);
`endif
    assign wr_slv_rsp = '0;
    assign wr_mst_req = '0;
    assign wr_take = 1'b0;
    assign wr_busy = '0;
    assign wr_quar = '0;
    assign wr_iso_set = 1'b0;
    assign wr_held = 1'b0;
    assign wr_late = 1'b0;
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
    mst_req_o.b_ready = HasWrite ? wr_mst_req.b_ready : 1'b0;
  end

  always_comb begin
    slv_rsp_o = rd_slv_rsp;
    slv_rsp_o.aw_ready = wr_slv_rsp.aw_ready;
    slv_rsp_o.w_ready = wr_slv_rsp.w_ready;
    slv_rsp_o.b = wr_slv_rsp.b;
    slv_rsp_o.b_valid = wr_slv_rsp.b_valid;
  end

  assign inj_taken_o = (inj_mode != AXI_INJ_NONE) && (rd_take || wr_take);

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
    // While the core is in reset, reports wait: they are logged after its release.
    if (core_rst) begin
      event_d = '0;
    end else if (rd_tmo_valid) begin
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
  // Every pin ID is held by at most one transaction of either direction.
  a_id_once : assert property (@(posedge clk_i) disable iff (!rst_ni) (rd_busy & wr_busy) == '0);
  a_one_ack : assert property (@(posedge clk_i) disable iff (!rst_ni)
                               $onehot0({rd_tmo_ack, wr_tmo_ack, rd_oth_ack, wr_oth_ack}));
  // verilog_format: on
`endif

endmodule
