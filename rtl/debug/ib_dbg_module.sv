// ib_dbg_module: the debug module: APB4 registers in the debug clock domain, the core-domain
// half at the core's debug ports, and the crossings between them (doc/debug.rst).
//
// Debug domain: ib_dbg_apb on dbg_clk_i / dbg_rst_ni; it keeps its state through a core reset.
// Core domain: ib_dbg_core_if on clk_i / rst_ni. Crossings, all through common cells:
// operation request and answer through ib_sync_handshake; haltreq and resethaltreq into the
// core and halted, running and "core out of reset" out of it through ib_sync_2ff; resume in
// and resumed out through ib_sync_pulse. Every crossing tolerates a reset of one side alone;
// APB4 transfers wait after a debug reset until the core status is synchronized. ndmreset_o
// (debug domain register) asserts the core domain's reset in front of its reset synchronizer.
// Latency: an abstract register read answers on the APB4 port in about seven debug cycles.
// Handshakes: APB4 completer; the core ports as in ib_core.
module ib_dbg_module #(
  parameter type apb_req_t = ib_if_pkg::ib_apb_req_t,
  parameter type apb_rsp_t = ib_if_pkg::ib_apb_rsp_t,
  parameter type reg_req_t = ib_if_pkg::ib_dbg_reg_req_t,
  parameter type reg_rsp_t = ib_if_pkg::ib_dbg_reg_rsp_t,
  parameter type mem_req_t = ib_if_pkg::ib_dbg_mem_req_t,
  parameter type mem_rsp_t = ib_if_pkg::ib_dbg_mem_rsp_t
) (
  // Debug clock domain
  input  logic     dbg_clk_i,
  input  logic     dbg_rst_ni,
  input  apb_req_t apb_req_i,
  output apb_rsp_t apb_rsp_o,
  output logic     ndmreset_o,
  // Core clock domain
  input  logic     clk_i,
  input  logic     rst_ni,
  output logic     halt_req_o,
  output logic     halt_on_reset_o,
  output logic     resume_req_o,
  input  logic     halted_i,
  input  logic     running_i,
  output logic     reg_req_valid_o,
  output reg_req_t reg_req_o,
  input  logic     reg_rsp_valid_i,
  input  reg_rsp_t reg_rsp_i,
  output logic     mem_req_valid_o,
  output mem_req_t mem_req_o,
  input  logic     mem_req_ready_i,
  input  logic     mem_rsp_valid_i,
  input  mem_rsp_t mem_rsp_i
);
  import ib_dbg_pkg::*;

  // Debug domain
  logic         d_halted;
  logic         d_running;
  logic         d_alive;
  logic         d_resumed;
  logic         d_status_valid;   // the status synchronizer holds sampled values
  apb_req_t     d_apb_req;
  apb_rsp_t     d_apb_rsp;
  logic         d_haltreq;
  logic         d_resethaltreq;
  logic         d_resume;
  logic         d_op_valid;
  logic         d_op_ready;
  dbg_cdc_req_t d_op;
  logic         d_rsp_valid;
  dbg_cdc_rsp_t d_rsp;
  // Core domain
  logic         c_haltreq;
  logic         c_resethaltreq;
  logic         c_resume;
  logic         c_resumed;
  logic         c_alive;
  logic         c_op_valid;
  logic         c_op_ready;
  dbg_cdc_req_t c_op;
  logic         c_rsp_valid;
  logic         c_rsp_ready;
  dbg_cdc_rsp_t c_rsp;

  ib_dbg_apb #(
    .apb_req_t(apb_req_t),
    .apb_rsp_t(apb_rsp_t)
  ) u_apb (
    .clk_i         (dbg_clk_i),
    .rst_ni        (dbg_rst_ni),
    .apb_req_i     (d_apb_req),
    .apb_rsp_o     (d_apb_rsp),
    .halted_i      (d_halted),
    .running_i     (d_running),
    .alive_i       (d_alive),
    .resumed_i     (d_resumed),
    .haltreq_o     (d_haltreq),
    .resethaltreq_o(d_resethaltreq),
    .ndmreset_o    (ndmreset_o),
    .resume_o      (d_resume),
    .op_valid_o    (d_op_valid),
    .op_ready_i    (d_op_ready),
    .op_o          (d_op),
    .rsp_valid_i   (d_rsp_valid),
    .rsp_i         (d_rsp)
  );

  // After a debug reset the status synchronizer shows its reset values for two edges: a
  // transfer waits (PREADY low, not seen by the registers) until it holds the core's state.
  always_comb begin
    d_apb_req = apb_req_i;
    d_apb_req.psel = apb_req_i.psel && d_status_valid;
    apb_rsp_o = d_apb_rsp;
    apb_rsp_o.pready = d_apb_rsp.pready && d_status_valid;
  end

  // ---------------------------------------------------------------------------------------------
  // Crossings
  // ---------------------------------------------------------------------------------------------
  // Both handshakes tolerate a reset of one side: a core reset drops an operation in flight
  // instead of carrying it out after the reset.
  ib_sync_handshake #(
    .data_t       (dbg_cdc_req_t),
    .ResetTolerant(1'b1)
  ) u_cdc_op (
    .src_clk_i  (dbg_clk_i),
    .src_rst_ni (dbg_rst_ni),
    .src_valid_i(d_op_valid),
    .src_ready_o(d_op_ready),
    .src_data_i (d_op),
    .dst_clk_i  (clk_i),
    .dst_rst_ni (rst_ni),
    .dst_valid_o(c_op_valid),
    .dst_ready_i(c_op_ready),
    .dst_data_o (c_op)
  );

  ib_sync_handshake #(
    .data_t       (dbg_cdc_rsp_t),
    .ResetTolerant(1'b1)
  ) u_cdc_rsp (
    .src_clk_i  (clk_i),
    .src_rst_ni (rst_ni),
    .src_valid_i(c_rsp_valid),
    .src_ready_o(c_rsp_ready),
    .src_data_i (c_rsp),
    .dst_clk_i  (dbg_clk_i),
    .dst_rst_ni (dbg_rst_ni),
    .dst_valid_o(d_rsp_valid),
    .dst_ready_i(1'b1),
    .dst_data_o (d_rsp)
  );

  ib_sync_2ff #(
    .Width(1)
  ) u_sync_haltreq (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   (d_haltreq),
    .q_o   (c_haltreq)
  );

  // Resets to 1: a halt-on-reset is assumed requested until the debug domain's value arrives.
  ib_sync_2ff #(
    .Width     (1),
    .ResetValue(1'b1)
  ) u_sync_resethaltreq (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   (d_resethaltreq),
    .q_o   (c_resethaltreq)
  );

  // The constant 1 reads 1 once the other bits hold sampled values (doc/common.rst).
  ib_sync_2ff #(
    .Width(4)
  ) u_sync_status (
    .clk_i (dbg_clk_i),
    .rst_ni(dbg_rst_ni),
    .d_i   ({1'b1, halted_i, running_i, c_alive}),
    .q_o   ({d_status_valid, d_halted, d_running, d_alive})
  );

  // Reset tolerant: a reset of either side makes no resume and no "resumed" pulse.
  ib_sync_pulse #(
    .ResetTolerant(1'b1)
  ) u_sync_resume (
    .src_clk_i  (dbg_clk_i),
    .src_rst_ni (dbg_rst_ni),
    .src_pulse_i(d_resume),
    .dst_clk_i  (clk_i),
    .dst_rst_ni (rst_ni),
    .dst_pulse_o(c_resume)
  );

  ib_sync_pulse #(
    .ResetTolerant(1'b1)
  ) u_sync_resumed (
    .src_clk_i  (clk_i),
    .src_rst_ni (rst_ni),
    .src_pulse_i(c_resumed),
    .dst_clk_i  (dbg_clk_i),
    .dst_rst_ni (dbg_rst_ni),
    .dst_pulse_o(d_resumed)
  );

  // ---------------------------------------------------------------------------------------------
  // Core domain
  // ---------------------------------------------------------------------------------------------
  ib_dbg_core_if #(
    .reg_req_t(reg_req_t),
    .reg_rsp_t(reg_rsp_t),
    .mem_req_t(mem_req_t),
    .mem_rsp_t(mem_rsp_t)
  ) u_core_if (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .haltreq_i      (c_haltreq),
    .resethaltreq_i (c_resethaltreq),
    .resume_i       (c_resume),
    .resumed_o      (c_resumed),
    .alive_o        (c_alive),
    .op_valid_i     (c_op_valid),
    .op_ready_o     (c_op_ready),
    .op_i           (c_op),
    .rsp_valid_o    (c_rsp_valid),
    .rsp_ready_i    (c_rsp_ready),
    .rsp_o          (c_rsp),
    .halt_req_o     (halt_req_o),
    .halt_on_reset_o(halt_on_reset_o),
    .resume_req_o   (resume_req_o),
    .halted_i       (halted_i),
    .reg_req_valid_o(reg_req_valid_o),
    .reg_req_o      (reg_req_o),
    .reg_rsp_valid_i(reg_rsp_valid_i),
    .reg_rsp_i      (reg_rsp_i),
    .mem_req_valid_o(mem_req_valid_o),
    .mem_req_o      (mem_req_o),
    .mem_req_ready_i(mem_req_ready_i),
    .mem_rsp_valid_i(mem_rsp_valid_i),
    .mem_rsp_i      (mem_rsp_i)
  );

endmodule
