// ib_sysreg_bus: fabric of the core-local register window (ib_pkg::SysRegBase, 64 KiB).
//
// Decodes address bits [15:12] of a request into the five blocks (ib_pkg::SysRegBlk*:
// interrupt controller, machine timer, fault collector, cache control, trace), raises the
// valid of exactly that block's target port and sends the request payload to all five. Each
// target registers its answer; the fabric returns, in the cycle after the request, the
// response of the block it selected, or err for an address outside the five blocks.
// Latency: response in the cycle after the request. Handshakes: one cycle of valid, no ready;
// the bus never waits and holds at most one access (the load-store unit issues one at a time).
module ib_sysreg_bus #(
  parameter ib_pkg::ib_cfg_t Cfg = ib_pkg::IbCfgFtl,
  parameter type sysreg_req_t = ib_if_pkg::ib_sysreg_req_t,
  parameter type sysreg_rsp_t = ib_if_pkg::ib_sysreg_rsp_t
) (
  // Clock and reset
  input  logic        clk_i,
  input  logic        rst_ni,
  // Initiator: the load-store unit
  input  logic        req_valid_i,
  input  sysreg_req_t req_i,
  output sysreg_rsp_t rsp_o,                // valid in the cycle after req_valid_i
  // Targets: one valid per block, shared payload, one registered response per block
  output logic        irq_req_valid_o,      // block 0: interrupt controller
  output logic        timer_req_valid_o,    // block 1: machine timer, software interrupt
  output logic        fault_req_valid_o,    // block 2: fault collector
  output logic        cache_req_valid_o,    // block 3: cache control
  output logic        trace_req_valid_o,    // block 4: trace encoder and buffer
  output sysreg_req_t blk_req_o,
  input  sysreg_rsp_t irq_rsp_i,
  input  sysreg_rsp_t timer_rsp_i,
  input  sysreg_rsp_t fault_rsp_i,
  input  sysreg_rsp_t cache_rsp_i,
  input  sysreg_rsp_t trace_rsp_i
);
  import ib_pkg::*;

  localparam int unsigned BlkLsb = SysRegBlockBits;

  // The configuration does not size the fabric: every shipped system has the five blocks.
  logic unused_cfg;
  assign unused_cfg = ^Cfg.IrqSources;

  // ---------------------------------------------------------------------------------------------
  // Request decode
  // ---------------------------------------------------------------------------------------------
  logic [3:0] blk;

  assign blk = req_i.addr[BlkLsb+:4];
  assign irq_req_valid_o = req_valid_i && (blk == SysRegBlkIrq);
  assign timer_req_valid_o = req_valid_i && (blk == SysRegBlkTimer);
  assign fault_req_valid_o = req_valid_i && (blk == SysRegBlkFault);
  assign cache_req_valid_o = req_valid_i && (blk == SysRegBlkCache);
  assign trace_req_valid_o = req_valid_i && (blk == SysRegBlkTrace);
  assign blk_req_o = req_i;

  // ---------------------------------------------------------------------------------------------
  // Response select: the block of last cycle's request
  // ---------------------------------------------------------------------------------------------
  logic       rsp_pending_q;
  logic [3:0] rsp_blk_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_pending_q <= 1'b0;
      rsp_blk_q <= '0;
    end else begin
      rsp_pending_q <= req_valid_i;
      if (req_valid_i) begin
        rsp_blk_q <= blk;
      end
    end
  end

  always_comb begin
    rsp_o = '0;
    if (rsp_pending_q) begin
      unique case (rsp_blk_q)
        SysRegBlkIrq: rsp_o = irq_rsp_i;
        SysRegBlkTimer: rsp_o = timer_rsp_i;
        SysRegBlkFault: rsp_o = fault_rsp_i;
        SysRegBlkCache: rsp_o = cache_rsp_i;
        SysRegBlkTrace: rsp_o = trace_rsp_i;
        default: rsp_o.err = 1'b1;
      endcase
    end
  end

`ifndef SYNTHESIS
  // One-hot target select, and a known block on every request.
  a_one_target :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
    {irq_req_valid_o, timer_req_valid_o, fault_req_valid_o, cache_req_valid_o, trace_req_valid_o}
  ))
  else $error("ib_sysreg_bus: more than one target selected");
  a_req_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_i |-> !$isunknown(req_i))
  else $error("ib_sysreg_bus: request with unknown payload");
  a_single_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_i |=> !req_valid_i)
  else $error("ib_sysreg_bus: requests in consecutive cycles");
`endif

endmodule
