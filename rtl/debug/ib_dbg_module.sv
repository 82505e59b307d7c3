// ib_dbg_module: the debug module: APB4 registers in the debug clock domain, the core-domain
// half at the core's debug ports, and the crossings between them (doc/debug.rst).
//
// Debug domain: ib_dbg_apb on dbg_clk_i / dbg_rst_ni; it keeps its state through a core reset.
// Core domain: ib_dbg_core_if on clk_i / rst_ni. Crossings, all through common cells:
// operation request and answer through ib_sync_handshake; the run-control status (halted,
// running, a toggle per resume) as one word through ib_sync_handshake, sent again whenever the
// crossing is free; haltreq and resethaltreq into the core and "core out of reset" out of it
// through ib_sync_2ff; resume in through ib_sync_pulse. Every crossing tolerates a reset of one
// side alone; APB4 transfers wait after a debug reset until "core out of reset" is
// synchronized, and the core counts as unavailable until a status word has arrived since it
// left reset. ndmreset_o (debug domain register) asserts the core domain's reset in front of
// its reset synchronizer, and is an output for the rest of the system. disable_i and auth_i
// (asynchronous levels) lock the module (ib_dbg_apb); disable_i also masks halt requests in
// the core domain and releases a halted core. tag_rst_ni (power-on reset, debug domain) resets
// only the operation tag.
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
  input  logic     tag_rst_ni,        // power-on reset in the debug domain
  input  apb_req_t apb_req_i,
  output apb_rsp_t apb_rsp_o,
  output logic     ndmreset_o,
  // Integration levels (asynchronous)
  input  logic     disable_i,         // debug disabled: the module is locked, no halt
  input  logic     auth_i,            // the debugger is authenticated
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
  logic         d_core_alive;     // core out of reset, synchronized
  logic         d_word_valid;     // d_word arrived since the core left reset
  logic         d_word_valid_q;
  dbg_cdc_status_t d_word_q;
  dbg_cdc_status_t d_word;
  logic         d_word_in;
  logic         d_disable;
  logic         d_auth;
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
  logic         c_disable;
  logic         c_status_ready;
  dbg_cdc_status_t c_status;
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
    .tag_rst_ni    (tag_rst_ni),
    .apb_req_i     (d_apb_req),
    .apb_rsp_o     (d_apb_rsp),
    .halted_i      (d_halted),
    .running_i     (d_running),
    .alive_i       (d_alive),
    .resumed_i     (d_resumed),
    .locked_i      (d_disable || !d_auth),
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

  // The constant 1 reads 1 once the other bit holds a sampled value (doc/common.rst).
  ib_sync_2ff #(
    .Width(2)
  ) u_sync_alive (
    .clk_i (dbg_clk_i),
    .rst_ni(dbg_rst_ni),
    .d_i   ({1'b1, c_alive}),
    .q_o   ({d_status_valid, d_core_alive})
  );

  // The status word is offered whenever the crossing is free (valid = ready, so the offer is
  // never withdrawn), so the debug domain receives a new sample every few cycles. A word that
  // arrives while the core is seen in reset is dropped: a word from before a core reset may
  // still arrive in the first cycles of the reset, never after "core out of reset" has fallen
  // and risen again (its low time exceeds a debug clock period, ib_dbg_core_if).
  assign c_status.halted = halted_i;
  assign c_status.running = running_i;
  assign c_status.resumed = c_resumed;

  ib_sync_handshake #(
    .data_t       (dbg_cdc_status_t),
    .ResetTolerant(1'b1)
  ) u_cdc_status (
    .src_clk_i  (clk_i),
    .src_rst_ni (rst_ni),
    .src_valid_i(c_status_ready),
    .src_ready_o(c_status_ready),
    .src_data_i (c_status),
    .dst_clk_i  (dbg_clk_i),
    .dst_rst_ni (dbg_rst_ni),
    .dst_valid_o(d_word_in),
    .dst_ready_i(1'b1),
    .dst_data_o (d_word)
  );

  always_ff @(posedge dbg_clk_i or negedge dbg_rst_ni) begin
    if (!dbg_rst_ni) begin
      d_word_valid_q <= 1'b0;
    end else if (!d_core_alive) begin
      d_word_valid_q <= 1'b0;
    end else if (d_word_in) begin
      d_word_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge dbg_clk_i) begin
    if (d_word_in && d_core_alive) begin
      d_word_q <= d_word;
    end
  end

  assign d_word_valid = d_word_valid_q && d_core_alive;
  assign d_alive = d_word_valid;
  assign d_halted = d_word_valid && d_word_q.halted;
  assign d_running = d_word_valid && d_word_q.running;
  assign d_resumed = d_word_q.resumed;

  // Integration levels: locked until sampled after a debug reset (disable resets to 1, auth
  // to 0); disable also reaches the core domain, where it resets to 1 as well.
  ib_sync_2ff #(
    .Width     (2),
    .ResetValue(2'b10)
  ) u_sync_lock (
    .clk_i (dbg_clk_i),
    .rst_ni(dbg_rst_ni),
    .d_i   ({disable_i, auth_i}),
    .q_o   ({d_disable, d_auth})
  );

  ib_sync_2ff #(
    .Width     (1),
    .ResetValue(1'b1)
  ) u_sync_disable (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   (disable_i),
    .q_o   (c_disable)
  );

  // Reset tolerant: a reset of either side makes no resume.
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
    .disable_i      (c_disable),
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
