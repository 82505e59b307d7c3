// ib_irq_ctrl_channel: ib_irq_ctrl in the channel configuration (16 sources), the top module of
// the equivalence proof of mutant 12 (dv/mutants/ib_irq_ctrl_12.eqy). No logic of its own.
module ib_irq_ctrl_channel (
  // Clock and reset
  input  logic                                  clk_i,
  input  logic                                  rst_ni,
  // Interrupt sources
  input  logic [ib_pkg::IbCfgChannel.IrqSources-1:0] irq_i,
  // System-register target port
  input  logic                                  sysreg_req_valid_i,
  input  ib_if_pkg::ib_sysreg_req_t             sysreg_req_i,
  output ib_if_pkg::ib_sysreg_rsp_t             sysreg_rsp_o,
  // Core: offer, acknowledge, mret and the top of the stack
  output logic                                  irq_req_valid_o,
  output ib_if_pkg::ib_irq_req_t                irq_req_o,
  input  logic                                  irq_ack_i,
  input  logic [1:0]                            irq_ack_kind_i,
  input  ib_if_pkg::ib_irq_ctx_t                irq_ack_ctx_i,
  input  logic [2:0]                            irq_ack_exc_i,
  input  logic                                  irq_mret_i,
  output logic                                  irq_ctx_top_valid_o,
  output ib_if_pkg::ib_irq_ctx_t                irq_ctx_top_o,
  output logic [2:0]                            irq_ctx_top_exc_o,
  // Core: levels and entry guard
  output logic [ib_if_pkg::IrqPrioMaxBits-1:0]  irq_level_o,
  output logic [ib_if_pkg::IrqPrioMaxBits-1:0]  irq_timer_level_o,
  output logic [ib_if_pkg::IrqPrioMaxBits-1:0]  irq_soft_level_o,
  output logic [3:0]                            irq_uguard_o
);
  ib_irq_ctrl #(
    .Cfg(ib_pkg::IbCfgChannel)
  ) u_irq_ctrl (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .irq_i              (irq_i),
    .sysreg_req_valid_i (sysreg_req_valid_i),
    .sysreg_req_i       (sysreg_req_i),
    .sysreg_rsp_o       (sysreg_rsp_o),
    .irq_req_valid_o    (irq_req_valid_o),
    .irq_req_o          (irq_req_o),
    .irq_ack_i          (irq_ack_i),
    .irq_ack_kind_i     (irq_ack_kind_i),
    .irq_ack_ctx_i      (irq_ack_ctx_i),
    .irq_ack_exc_i      (irq_ack_exc_i),
    .irq_mret_i         (irq_mret_i),
    .irq_ctx_top_valid_o(irq_ctx_top_valid_o),
    .irq_ctx_top_o      (irq_ctx_top_o),
    .irq_ctx_top_exc_o  (irq_ctx_top_exc_o),
    .irq_level_o        (irq_level_o),
    .irq_timer_level_o  (irq_timer_level_o),
    .irq_soft_level_o   (irq_soft_level_o),
    .irq_uguard_o       (irq_uguard_o)
  );
endmodule
