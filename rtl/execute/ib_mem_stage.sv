// ib_mem_stage: MEM stage. Passes the pair to writeback whenever writeback can take it, takes
// the load-store unit's response when it is there, merges the memory exception into the
// instruction record and selects each slot's final value (load data, multiply result or the
// execute result) for writeback.
//
// Flow: the stage holds while writeback holds (wfi, or a memory operation waiting there for its
// answer) and for the one cycle in which the load-store unit starts a read that waited behind
// an older operation (lsu_hold_i): all registers, so its hold and advance come from registers
// alone. A memory
// operation whose answer is not there in its memory cycle (lsu_rsp_valid_i low: a D-cache
// miss, an uncached, device or peripheral access, a TCM word being corrected, a wait for the
// store buffer) moves on all the same, marked waiting (wb_wait_o, a flop input only), and
// writeback takes its answer when the load-store unit gives it. Nothing moves into the stage
// while writeback holds.
// Forwarding: the execute result register of each slot is a forwarding source; late results
// (load, multiply) are forwarded from writeback only (the scoreboard keeps their consumers in
// issue). Flush: a trap or redirect in writeback empties the stage; a mispredict never does,
// because every instruction here is older than the branch in execute.
// Latency: one cycle.
module ib_mem_stage #(
  parameter ib_pkg::ib_cfg_t Cfg = ib_pkg::IbCfgFtl
) (
  // Clock and reset
  input  logic                                clk_i,
  input  logic                                rst_ni,
  // From execute
  input  logic                                ex_advance_i,
  input  logic [1:0]                          ex_valid_i,
  input  ib_backend_pkg::ib_pipe_slot_t [1:0] ex_slot_i,
  input  ib_backend_pkg::ib_mem_rec_t         ex_mem_rec_i,
  input  ib_backend_pkg::ib_csr_rec_t         ex_csr_rec_i,
  // Writeback state
  input  logic                                wb_flush_i,
  input  logic                                wb_hold_i,
  input  logic                                lsu_hold_i,      // a read starts late (register)
  // Load-store unit response and multiplier result
  input  logic                                lsu_rsp_valid_i,
  input  ib_if_pkg::ib_lsu_rsp_t              lsu_rsp_i,
  input  logic [31:0]                         mul_result_i,
  // Stage state
  output logic                                mem_valid_o,     // any slot valid
  output logic                                mem_hold_o,
  output logic                                mem_advance_o,   // moves to writeback now
  output logic                                mem_free_o,      // can take an execute pair
  output logic                                mem_serial_o,
  output logic                                mem_lsu_wait_o,  // memory operation in flight
  output ib_backend_pkg::ib_prod_t [1:0]      mem_prod_o,
  output logic [1:0]                          mem_late_o,
  output logic [1:0][31:0]                    mem_fwd_o,
  output logic [1:0][31:0]                    mem_pc_o,        // stage register (triggers)
  output logic [1:0]                          mem_is_lsu_o,    // stage register (triggers)
  // Towards writeback, taken when mem_advance_o
  output logic [1:0]                          wb_valid_o,
  output logic                                wb_wait_o,       // memory operation unanswered
  output ib_backend_pkg::ib_pipe_slot_t [1:0] wb_slot_o,
  output ib_backend_pkg::ib_mem_rec_t         wb_mem_rec_o,    // for the triggers
  output ib_backend_pkg::ib_wb_mem_t          wb_access_o,     // for the retire port
  output ib_backend_pkg::ib_csr_rec_t         wb_csr_rec_o
);
  import ib_if_pkg::*;
  import ib_backend_pkg::*;

  if (Cfg.StoreBufDepth < 1) begin : g_bad_store_buf
    $fatal(1, "ib_mem_stage: a store buffer is required, StoreBufDepth is %0d", Cfg.StoreBufDepth);
  end

  logic [1:0]          mem_valid_q;
  ib_pipe_slot_t [1:0] mem_q;
  ib_mem_rec_t         mem_rec_q;
  ib_csr_rec_t         csr_rec_q;

  // ---------------------------------------------------------------------------------------------
  // Stage flow
  // ---------------------------------------------------------------------------------------------
  logic [1:0] lsu_slot;

  assign lsu_slot[0] = mem_valid_q[0] && mem_q[0].is_lsu;
  assign lsu_slot[1] = mem_valid_q[1] && mem_q[1].is_lsu;
  assign mem_valid_o = |mem_valid_q;
  assign mem_lsu_wait_o = |lsu_slot;
  // Hold and advance from writeback's registered hold only; an execute pair enters only when
  // writeback does not hold, so that no consumer leaves execute with the value of a late
  // producer that still waits in writeback.
  assign mem_hold_o = mem_valid_o && (wb_hold_i || lsu_hold_i);
  assign mem_advance_o = mem_valid_o && !wb_hold_i && !lsu_hold_i;
  assign mem_free_o = !wb_hold_i && !lsu_hold_i;
  // The answer is late in the cycle: it reaches only the data inputs of writeback's registers.
  assign wb_wait_o = mem_lsu_wait_o && !lsu_rsp_valid_i;
  assign mem_serial_o = mem_valid_q[0] && mem_q[0].serial;

  for (genvar s = 0; s < 2; s++) begin : g_prod
    assign mem_prod_o[s].valid = mem_valid_q[s];
    assign mem_prod_o[s].rd_we = mem_q[s].rd_we;
    assign mem_prod_o[s].rd = mem_q[s].rd;
    assign mem_late_o[s] = mem_q[s].late;
    assign mem_fwd_o[s] = mem_q[s].result;
    assign mem_pc_o[s] = mem_q[s].pc;
    assign mem_is_lsu_o[s] = mem_q[s].is_lsu;
  end

  // ---------------------------------------------------------------------------------------------
  // Final values and memory exceptions
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    for (int s = 0; s < 2; s++) begin
      wb_slot_o[s] = mem_q[s];
      if (lsu_slot[s]) begin
        wb_slot_o[s].result = lsu_rsp_i.rdata;
        if (lsu_rsp_valid_i && lsu_rsp_i.exc) begin
          wb_slot_o[s].exc = 1'b1;
          wb_slot_o[s].exc_cause = lsu_rsp_i.exc_cause;
          wb_slot_o[s].exc_tval = lsu_rsp_i.exc_tval;
          wb_slot_o[s].rd_we = 1'b0;
        end
      end else if (mem_q[s].is_mul) begin
        wb_slot_o[s].result = mul_result_i;
      end
    end
  end

  assign wb_valid_o = mem_valid_q;
  assign wb_mem_rec_o = mem_rec_q;
  // The access as the load-store unit answers it; taken with a memory operation's response.
  assign wb_access_o.op = mem_rec_q.op;
  assign wb_access_o.addr = mem_rec_q.addr;
  assign wb_access_o.be = lsu_rsp_i.be;
  assign wb_access_o.wdata = lsu_rsp_i.wdata;
  assign wb_csr_rec_o = csr_rec_q;

  // ---------------------------------------------------------------------------------------------
  // Stage register
  // ---------------------------------------------------------------------------------------------
  logic [1:0] mem_valid_d;

  always_comb begin
    if (wb_flush_i) begin
      mem_valid_d = 2'b00;
    end else if (ex_advance_i) begin
      mem_valid_d = ex_valid_i;
    end else if (mem_hold_o) begin
      mem_valid_d = mem_valid_q;
    end else begin
      mem_valid_d = 2'b00;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_valid_q <= 2'b00;
    end else begin
      mem_valid_q <= mem_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ex_advance_i) begin
      mem_q <= ex_slot_i;
      mem_rec_q <= ex_mem_rec_i;
      csr_rec_q <= ex_csr_rec_i;
    end
  end

`ifndef SYNTHESIS
  // At most one memory operation per pair; execute only moves into a free stage.
  a_one_lsu :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(lsu_slot[0] && lsu_slot[1]))
  else $error("ib_mem_stage: two memory operations in the stage");
  a_advance_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ex_advance_i |-> mem_free_o)
  else $error("ib_mem_stage: execute moved into an occupied stage");
  // The load-store unit holds the stage only for an operation that does not answer then.
  a_lsu_hold_lsu :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lsu_hold_i |-> mem_lsu_wait_o && !lsu_rsp_valid_i)
  else $error("ib_mem_stage: load-store hold without its operation, or with its answer");
  // No stage moves while writeback holds.
  a_hold_no_move :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wb_hold_i |-> !mem_advance_o && !ex_advance_i)
  else $error("ib_mem_stage: a stage moved while writeback holds");
  a_valid_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mem_valid_q[1] |-> mem_valid_q[0])
  else $error("ib_mem_stage: slot 1 valid without slot 0");
`endif

endmodule
