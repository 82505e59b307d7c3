// ib_lsu_pend: the load-store unit's pending request.
//
// The backend passes a memory operation to writeback without its answer and may move the next
// memory operation into its memory stage in the same cycle; that request is held here (the
// backend holds it in its memory stage while writeback waits) until the older operation
// answers, and is decoded again from this register (ib_lsu_decode) for its entry into the
// operation registers. The backend moves nothing into the memory stage while writeback waits,
// so one register is enough. A flush clears it.
// Latency: the request enters here at the clock edge of capture_i, leaves at that of start_i.
// Handshakes: none (the unit's capture and start strobes).
module ib_lsu_pend #(
  parameter ib_pkg::ib_cfg_t Cfg = ib_pkg::IbCfgFtl,
  parameter type lsu_req_t = ib_if_pkg::ib_lsu_req_t
) (
  // ---------------------------------------------------------------- clock and reset
  input  logic                      clk_i,          // core clock
  input  logic                      rst_ni,         // asynchronous reset, active low
  // ---------------------------------------------------------------- control
  input  logic                      capture_i,      // a request enters
  input  lsu_req_t                  req_i,
  input  logic                      user_i,         // its data privilege is U
  input  logic                      start_i,        // it enters the operation registers
  input  logic                      flush_i,        // it is flushed
  // ---------------------------------------------------------------- pending request
  output logic                      valid_o,
  output lsu_req_t                  req_o,
  output logic                      user_o,
  // ---------------------------------------------------------------- its decode
  output logic                      load_like_o,
  output ib_if_pkg::ib_size_e       size_o,
  output logic                      in_periph_o,
  output logic                      in_sysreg_o,
  output logic                      in_device_o,
  output logic                      in_dcache_o,
  output ib_if_pkg::ib_pma_e        pma_o,
  output logic                      nibble_dtcm_o,
  output logic                      exc_o,
  output ib_riscv_pkg::exc_cause_e  cause_o,
  output logic [3:0]                be_o,
  output logic [31:0]               lane_data_o
);
  logic     valid_q;
  lsu_req_t req_q;
  logic     user_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else if (flush_i || start_i) begin
      valid_q <= 1'b0;
    end else if (capture_i) begin
      valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (capture_i) begin
      req_q <= req_i;
      user_q <= user_i;
    end
  end

  assign valid_o = valid_q;
  assign req_o = req_q;
  assign user_o = user_q;

  ib_lsu_decode #(
    .Cfg      (Cfg),
    .lsu_req_t(lsu_req_t)
  ) u_decode (
    .req_i        (req_q),
    .load_like_o  (load_like_o),
    .size_o       (size_o),
    .misaligned_o (),
    .in_periph_o  (in_periph_o),
    .in_sysreg_o  (in_sysreg_o),
    .in_device_o  (in_device_o),
    .in_dcache_o  (in_dcache_o),
    .pma_o        (pma_o),
    .cbo_o        (),
    .nibble_itcm_o(),
    .nibble_dtcm_o(nibble_dtcm_o),
    .exc_o        (exc_o),
    .cause_o      (cause_o),
    .be_o         (be_o),
    .lane_data_o  (lane_data_o)
  );

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  // One request at a time: none enters while one is pending, and only a pending one starts.
  a_pend_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) capture_i |-> !valid_q)
  else $error("ib_lsu_pend: a request entered while one is pending");
  a_pend_start_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> valid_q)
  else $error("ib_lsu_pend: start without a pending request");
`endif

endmodule
