// ib_dbg_core_if: core-domain half of the debug module, between the crossings and the core's
// debug ports.
//
// Run control: halt_req_o is the synchronized haltreq, or the halt-on-reset request while the
// check that follows a core reset is pending (halt_on_reset_o). The synchronizer of
// resethaltreq resets to 1, so a halt-on-reset is requested from the first cycle after reset
// until the debug domain's value has arrived (SettleCycles), earlier than the first instruction
// can reach writeback; the check ends when the core halts or the value is 0.
// A resume (resume_i) is held until no operation is in progress (state idle: no debug memory
// access can be in flight in the load-store unit) and then forwarded on resume_req_o, so the
// core never leaves debug mode under a system-bus access. disable_i (synchronized) masks every
// halt request and resumes a halted core once idle. resumed_o toggles each time the core
// leaves debug mode. alive_o rises only once the check has settled, so that even the shortest core
// reset (two edges of the reset synchronizer) holds it low for longer than a debug clock
// period at the specified clocks, and the debug domain sees every core reset.
// Operations: one request from the crossing (op_valid_i/op_ready_o) becomes an abstract
// register access (reg_req_valid_o, one cycle) or a memory access (mem_req_valid_o until
// mem_req_ready_i), or is answered at once with NOT_HALTED when the core is not halted (also
// when it resumes before the memory port took the access). The answer is offered on
// rsp_valid_o until rsp_ready_i.
// Latency: a register access answers three cycles after op_valid_i. Handshakes: valid/ready.
module ib_dbg_core_if #(
  parameter type op_req_t = ib_dbg_pkg::dbg_cdc_req_t,
  parameter type op_rsp_t = ib_dbg_pkg::dbg_cdc_rsp_t,
  parameter type reg_req_t = ib_if_pkg::ib_dbg_reg_req_t,
  parameter type reg_rsp_t = ib_if_pkg::ib_dbg_reg_rsp_t,
  parameter type mem_req_t = ib_if_pkg::ib_dbg_mem_req_t,
  parameter type mem_rsp_t = ib_if_pkg::ib_dbg_mem_rsp_t,
  parameter int unsigned SettleCycles = 3
) (
  // Clock and reset (core domain)
  input  logic     clk_i,
  input  logic     rst_ni,
  // Run control from the crossings (synchronized)
  input  logic     haltreq_i,
  input  logic     resethaltreq_i,
  input  logic     resume_i,          // pulse
  input  logic     disable_i,         // debug disabled (synchronized)
  output logic     resumed_o,         // toggles when the core leaves debug mode
  output logic     alive_o,           // the core domain is out of reset
  // Operation from the crossing and its answer
  input  logic     op_valid_i,
  output logic     op_ready_o,
  input  op_req_t  op_i,
  output logic     rsp_valid_o,
  input  logic     rsp_ready_i,
  output op_rsp_t  rsp_o,
  // Core debug ports
  output logic     halt_req_o,
  output logic     halt_on_reset_o,
  output logic     resume_req_o,
  input  logic     halted_i,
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

  if (SettleCycles < 3 || SettleCycles > 7) begin : g_bad_settle
    $fatal(1, "ib_dbg_core_if: SettleCycles must be 3..7, is %0d", SettleCycles);
  end

  // ---------------------------------------------------------------------------------------------
  // Run control
  // ---------------------------------------------------------------------------------------------
  logic [2:0] settle_q;
  logic       settled;
  logic       reset_check_q;   // halt-on-reset check pending since the core reset
  logic       halted_q;
  logic       alive_q;         // out of reset and settled: low at least SettleCycles + 1
  logic       resumed_q;
  logic       resume_pend_q;   // resume requested, waiting for the operation to end
  logic       resume_go;

  assign settled = (settle_q == 3'(SettleCycles));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= '0;
      reset_check_q <= 1'b1;
      halted_q <= 1'b0;
      alive_q <= 1'b0;
      resumed_q <= 1'b0;
      resume_pend_q <= 1'b0;
    end else begin
      if (halted_q && !halted_i) begin
        resumed_q <= !resumed_q;
      end
      if (resume_go) begin
        resume_pend_q <= 1'b0;
      end else if (resume_i && halted_i) begin
        resume_pend_q <= 1'b1;
      end
      alive_q <= settled;
      if (!settled) begin
        settle_q <= settle_q + 3'd1;
      end
      if (halted_i || (settled && !resethaltreq_i)) begin
        reset_check_q <= 1'b0;
      end
      halted_q <= halted_i;
    end
  end

  assign halt_on_reset_o = reset_check_q && resethaltreq_i && !disable_i;
  assign halt_req_o = (haltreq_i || halt_on_reset_o) && !disable_i;
  assign resumed_o = resumed_q;
  assign alive_o = alive_q;

  // ---------------------------------------------------------------------------------------------
  // Operations
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [2:0] {
    ST_IDLE,
    ST_REG_WAIT,
    ST_MEM_REQ,
    ST_MEM_WAIT,
    ST_ANSWER
  } state_e;

  state_e  state_q;
  state_e  state_d;
  op_req_t op_q;
  op_rsp_t rsp_q;
  op_rsp_t rsp_d;
  logic    rsp_load;

  assign op_ready_o = (state_q == ST_IDLE);

  // The resume waits for the operation in progress; an operation offered in the same cycle is
  // taken first (it was requested before the resume could be seen here).
  assign resume_go = halted_i && (state_q == ST_IDLE) && !op_valid_i &&
                     (resume_pend_q || resume_i || disable_i);
  assign resume_req_o = resume_go;

  always_comb begin
    state_d = state_q;
    rsp_load = 1'b0;
    rsp_d = '0;
    unique case (state_q)
      ST_IDLE: begin
        if (op_valid_i) begin
          if (!halted_i) begin
            rsp_load = 1'b1;
            rsp_d.tag = op_i.tag;
            rsp_d.result = DBG_RESULT_NOT_HALTED;
            state_d = ST_ANSWER;
          end else begin
            state_d = op_i.is_mem ? ST_MEM_REQ : ST_REG_WAIT;
          end
        end
      end
      ST_REG_WAIT: begin
        if (reg_rsp_valid_i) begin
          rsp_load = 1'b1;
          rsp_d.tag = op_q.tag;
          rsp_d.rdata = reg_rsp_i.rdata;
          rsp_d.result = !reg_rsp_i.err ? DBG_RESULT_OK :
                         (halted_i ? DBG_RESULT_FAULT : DBG_RESULT_NOT_HALTED);
          state_d = ST_ANSWER;
        end
      end
      ST_MEM_REQ: begin
        if (mem_req_ready_i) begin
          state_d = ST_MEM_WAIT;
        end else if (!halted_i) begin
          rsp_load = 1'b1;
          rsp_d.tag = op_q.tag;
          rsp_d.result = DBG_RESULT_NOT_HALTED;
          state_d = ST_ANSWER;
        end
      end
      ST_MEM_WAIT: begin
        if (mem_rsp_valid_i) begin
          rsp_load = 1'b1;
          rsp_d.tag = op_q.tag;
          rsp_d.rdata = mem_rsp_i.rdata;
          rsp_d.result = mem_rsp_i.err ? DBG_RESULT_FAULT : DBG_RESULT_OK;
          state_d = ST_ANSWER;
        end
      end
      default: begin
        if (rsp_ready_i) begin
          state_d = ST_IDLE;
        end
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (op_valid_i && op_ready_o) begin
      op_q <= op_i;
    end
    if (rsp_load) begin
      rsp_q <= rsp_d;
    end
  end

  // The register request leaves in the cycle after the operation was taken.
  logic reg_go_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_go_q <= 1'b0;
    end else begin
      reg_go_q <= op_valid_i && op_ready_o && halted_i && !op_i.is_mem;
    end
  end

  always_comb begin
    reg_req_o = '0;
    reg_req_o.we = op_q.we;
    reg_req_o.is_csr = op_q.is_csr;
    reg_req_o.addr = op_q.addr[11:0];
    reg_req_o.wdata = op_q.wdata;
    mem_req_o = '0;
    mem_req_o.we = op_q.we;
    mem_req_o.size = op_q.size;
    mem_req_o.addr = op_q.addr;
    mem_req_o.wdata = op_q.wdata;
  end

  // The kind of a taken operation was decided from op_i.
  logic unused_op_kind;
  assign unused_op_kind = op_q.is_mem;

  assign reg_req_valid_o = reg_go_q;
  assign mem_req_valid_o = (state_q == ST_MEM_REQ) && halted_i;
  assign rsp_valid_o = (state_q == ST_ANSWER);
  assign rsp_o = rsp_q;

`ifndef SYNTHESIS
  a_rsp_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid_o && !rsp_ready_i |=> rsp_valid_o && $stable(
    rsp_o
  ))
  else $error("ib_dbg_core_if: answer withdrawn or changed before it was taken");
  a_mem_req_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mem_req_valid_o && !mem_req_ready_i |=> !halted_i || (mem_req_valid_o && $stable(
    mem_req_o
  )))
  else $error("ib_dbg_core_if: memory request withdrawn while halted");
  a_resume_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    resume_req_o |-> (state_q == ST_IDLE) && !op_valid_i)
  else $error("ib_dbg_core_if: resume forwarded while an operation is in progress");
  a_resume_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q != ST_IDLE) && halted_i |=> halted_i)
  else $error("ib_dbg_core_if: the core left debug mode during an operation");
  a_reg_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    reg_rsp_valid_i |-> (state_q == ST_REG_WAIT))
  else $error("ib_dbg_core_if: register answer without a request");
`endif

endmodule
