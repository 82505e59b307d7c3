// ib_dbg_lsu_mux: presents the debug module's memory accesses to the load-store unit while the
// core is halted, between the backend and ib_lsu.
//
// An access accepted on the debug port (mem_req_valid_i && mem_req_ready_o, only while halted
// and idle) becomes a memory-slot operation: a zero-extending load or a store as the
// execute-to-memory request (one cycle of lsu_req_valid_o), lsu_nonspec_o while it waits in the
// memory stage, then in the cycle after its response lsu_commit_o (lsu_flush_o if it faulted).
// A store is followed by a fence, answered when the store buffer is empty, so a written word
// has reached memory when the debug port answers. The answer (mem_rsp_valid_o, one cycle) has
// the load data and err for an access fault. While an access is in flight the backend's
// load-store signals are not forwarded and it sees no response; it is empty while halted.
// Latency: a DTCM load answers four cycles after acceptance; a store adds its drain.
// Handshakes: debug request valid/ready, one response per request in order.
module ib_dbg_lsu_mux #(
  parameter type lsu_req_t = ib_if_pkg::ib_lsu_req_t,
  parameter type lsu_rsp_t = ib_if_pkg::ib_lsu_rsp_t,
  parameter type mem_req_t = ib_if_pkg::ib_dbg_mem_req_t,
  parameter type mem_rsp_t = ib_if_pkg::ib_dbg_mem_rsp_t
) (
  // Clock and reset (core domain)
  input  logic     clk_i,
  input  logic     rst_ni,
  // Debug-mode state
  input  logic     halted_i,
  // Debug memory port
  input  logic     mem_req_valid_i,
  input  mem_req_t mem_req_i,
  output logic     mem_req_ready_o,
  output logic     mem_rsp_valid_o,
  output mem_rsp_t mem_rsp_o,
  // Backend side
  input  logic     be_req_valid_i,
  input  lsu_req_t be_req_i,
  output logic     be_rsp_valid_o,
  output lsu_rsp_t be_rsp_o,
  input  logic     be_nonspec_i,
  input  logic     be_commit_i,
  input  logic     be_flush_i,
  // Load-store unit side
  output logic     lsu_req_valid_o,
  output lsu_req_t lsu_req_o,
  input  logic     lsu_rsp_valid_i,
  input  lsu_rsp_t lsu_rsp_i,
  output logic     lsu_nonspec_o,
  output logic     lsu_commit_o,
  output logic     lsu_flush_o
);
  import ib_if_pkg::*;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_ACCESS,        // request in the execute-to-memory handshake
    ST_ACCESS_WAIT,   // waiting in the memory stage
    ST_ACCESS_DONE,   // writeback: commit or flush
    ST_FENCE,         // fence request behind a store
    ST_FENCE_WAIT,
    ST_FENCE_DONE,
    ST_ANSWER
  } state_e;

  state_e      state_q;
  state_e      state_d;
  mem_req_t    req_q;
  logic [31:0] rdata_q;
  logic        err_q;

  // ---------------------------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------------------------
  assign mem_req_ready_o = halted_i && (state_q == ST_IDLE);

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      ST_IDLE: begin
        if (mem_req_valid_i && mem_req_ready_o) begin
          state_d = ST_ACCESS;
        end
      end
      ST_ACCESS: state_d = ST_ACCESS_WAIT;
      ST_ACCESS_WAIT: begin
        if (lsu_rsp_valid_i) begin
          state_d = ST_ACCESS_DONE;
        end
      end
      ST_ACCESS_DONE: state_d = (req_q.we && !err_q) ? ST_FENCE : ST_ANSWER;
      ST_FENCE: state_d = ST_FENCE_WAIT;
      ST_FENCE_WAIT: begin
        if (lsu_rsp_valid_i) begin
          state_d = ST_FENCE_DONE;
        end
      end
      ST_FENCE_DONE: state_d = ST_ANSWER;
      default: state_d = ST_IDLE;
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
    if (mem_req_valid_i && mem_req_ready_o) begin
      req_q <= mem_req_i;
    end
    if ((state_q == ST_ACCESS_WAIT) && lsu_rsp_valid_i) begin
      rdata_q <= lsu_rsp_i.rdata;
      err_q <= lsu_rsp_i.exc;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Load-store unit signals
  // ---------------------------------------------------------------------------------------------
  logic     dbg_active;
  lsu_req_t dbg_req;

  assign dbg_active = (state_q != ST_IDLE);

  always_comb begin
    dbg_req = '0;
    dbg_req.op = (state_q == ST_FENCE) ? LSU_FENCE : (req_q.we ? LSU_STORE : LSU_LOAD);
    dbg_req.amo_op = AMO_SWAP;
    dbg_req.size = req_q.size;
    dbg_req.unsigned_load = 1'b1;
    dbg_req.addr = req_q.addr;
    dbg_req.wdata = req_q.wdata;
  end

  always_comb begin
    if (dbg_active) begin
      lsu_req_valid_o = (state_q == ST_ACCESS) || (state_q == ST_FENCE);
      lsu_req_o = dbg_req;
      lsu_nonspec_o = 1'b1;
      lsu_commit_o = ((state_q == ST_ACCESS_DONE) && !err_q) || (state_q == ST_FENCE_DONE);
      lsu_flush_o = (state_q == ST_ACCESS_DONE) && err_q;
    end else begin
      lsu_req_valid_o = be_req_valid_i;
      lsu_req_o = be_req_i;
      lsu_nonspec_o = be_nonspec_i;
      lsu_commit_o = be_commit_i;
      lsu_flush_o = be_flush_i;
    end
  end

  assign be_rsp_valid_o = lsu_rsp_valid_i && !dbg_active;
  assign be_rsp_o = lsu_rsp_i;

  assign mem_rsp_valid_o = (state_q == ST_ANSWER);
  assign mem_rsp_o.rdata = rdata_q;
  assign mem_rsp_o.err = err_q;

`ifndef SYNTHESIS
  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mem_req_valid_i && !mem_req_ready_o && halted_i |=>
    !halted_i || (mem_req_valid_i && $stable(
    mem_req_i
  )))
  else $error("ib_dbg_lsu_mux: debug request withdrawn or changed while halted");
  a_backend_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dbg_active |-> !be_req_valid_i)
  else $error("ib_dbg_lsu_mux: backend memory request during a debug access");
  a_halted_while_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dbg_active |-> halted_i)
  else $error("ib_dbg_lsu_mux: debug access while not halted");
`endif

endmodule
