// ib_sysreg_err_target: a system-register target with no registers, for a block whose unit is
// not built: every access to the block answers err (and rdata 0) in the next cycle, as the
// system-register bus specifies for an unmapped register (doc/irq.rst).
// Latency: response in the cycle after the request. Handshakes: one cycle of valid, no ready.
module ib_sysreg_err_target #(
  parameter type sysreg_rsp_t = ib_if_pkg::ib_sysreg_rsp_t
) (
  // Clock and reset
  input  logic        clk_i,
  input  logic        rst_ni,
  // Target port: the request payload is not needed to answer err
  input  logic        sysreg_req_valid_i,
  output sysreg_rsp_t sysreg_rsp_o
);
  logic err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= 1'b0;
    end else begin
      err_q <= sysreg_req_valid_i;
    end
  end

  always_comb begin
    sysreg_rsp_o = '0;
    sysreg_rsp_o.err = err_q;
  end

endmodule
