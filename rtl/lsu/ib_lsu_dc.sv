// ib_lsu_dc: the load-store unit's D-cache side: the requests of the execute-stage load, of the
// memory-stage operation and of the store-buffer drain, their selection (ib_lsu_dc_sel) and the
// D-cache's kill.
//
// Execute: an aligned load of Memory (address bit 31 set, bit 30 clear) is presented like a TCM
// read, from registers and the address alone, while no D-cache operation of the unit owes a
// response; one granted that does not enter the operation registers in that cycle has its
// response dropped by the kill of the next cycle, which then owes no other response. Uncached
// loads are requested from the memory stage: a bus read is not made speculatively. Memory: a
// load retry or uncached load (MEM_DC_REQ), a device load, LR, SC, AMO or cbo once the store
// buffer is empty and nothing older can trap (MEM_DC_WAIT). Drain: a committed store to Memory,
// Uncached or Device, never while a D-cache load of the unit waits for its response (its
// forwarding match would miss an entry that left). Kill: a flush kills the owed response and a
// request presented in its cycle (the D-cache refuses it then); a denial of a load waiting for
// its response kills one cycle later, from a register; so does a speculative grant dropped.
// Latency: combinational requests; the kills of a denial and of a dropped grant one cycle
// later. Handshakes: valid/ready on the D-cache port, responses in order, no ready.
module ib_lsu_dc #(
  parameter type dc_req_t = ib_if_pkg::ib_dc_req_t
) (
  // ---------------------------------------------------------------- clock and reset
  input  logic                      clk_i,           // core clock
  input  logic                      rst_ni,          // asynchronous reset, active low
  // ---------------------------------------------------------------- execute-stage load
  input  logic                      ex_live_i,       // a load in execute may be presented
  input  logic                      ex_misaligned_i,
  input  logic [31:0]               ex_addr_i,
  input  ib_if_pkg::ib_amo_op_e     ex_amo_op_i,
  input  ib_if_pkg::ib_size_e       ex_size_i,
  input  ib_if_pkg::ib_pma_e        ex_pma_i,
  input  logic [3:0]                ex_be_i,
  input  logic                      ex_user_i,
  input  logic                      ex_capture_i,    // it enters the operation registers now
  output logic                      ex_granted_o,    // it was granted
  // ---------------------------------------------------------------- memory-stage operation
  input  logic                      mem_req_state_i, // MEM_DC_REQ
  input  logic                      mem_wait_state_i,// MEM_DC_WAIT
  input  logic                      mem_rsp_state_i, // MEM_DC_RSP
  input  logic                      mem_ready_i,     // store buffer empty, nothing older traps
  input  ib_if_pkg::ib_lsu_op_e     mem_op_i,
  input  ib_if_pkg::ib_amo_op_e     mem_amo_op_i,
  input  ib_if_pkg::ib_size_e       mem_size_i,
  input  ib_if_pkg::ib_pma_e        mem_pma_i,
  input  logic                      mem_user_i,
  input  logic [31:0]               mem_addr_i,
  input  logic [3:0]                mem_be_i,
  input  logic [31:0]               mem_operand_i,   // SC data, AMO operand
  input  logic                      mem_reuse_i,     // uncached load: take the kept read
  input  logic                      deny_now_i,      // a denial withdraws the request now
  input  logic                      deny_wait_i,     // a denial answers from MEM_RESPOND next
  input  logic                      flush_i,         // the operation is flushed
  output logic                      mem_valid_o,     // the operation requests the port
  output logic                      mem_granted_o,   // and is granted
  output logic                      deny_kill_q_o,   // the kill of a denied load (register)
  // ---------------------------------------------------------------- store-buffer head
  input  logic                      drain_valid_i,   // committed head for the D-cache port
  input  logic                      drain_user_i,
  input  logic [29:0]               drain_word_i,
  input  logic [3:0]                drain_be_i,
  input  logic [31:0]               drain_data_i,
  output logic                      drain_ready_o,
  // ---------------------------------------------------------------- D-cache port
  output logic                      dc_valid_o,
  output dc_req_t                   dc_req_o,
  input  logic                      dc_ready_i,
  input  logic                      dc_rsp_valid_i,
  output logic                      dc_kill_o
);
  import ib_pkg::*;
  import ib_if_pkg::*;

  function automatic ib_pma_e pma_of(logic [31:0] addr);
    if (in_device(addr)) begin
      return PMA_DEVICE;
    end
    return addr[30] ? PMA_UNCACHED : PMA_CACHED;
  endfunction

  function automatic ib_size_e size_of_be(logic [3:0] be);
    unique case (be)
      4'b0001, 4'b0010, 4'b0100, 4'b1000: return SIZE_BYTE;
      4'b0011, 4'b1100:                   return SIZE_HALF;
      default:                            return SIZE_WORD;
    endcase
  endfunction

  logic      ex_live;
  logic      ex_valid;
  dc_req_t   ex_req;
  dc_req_t   mem_req;
  logic      drain_valid;
  dc_req_t   drain_req;
  ib_dc_op_e mem_dc_op;
  logic      spec_drop_q;   // the execute-stage load granted last cycle did not enter
  logic      deny_kill_q;

  assign ex_live = ex_live_i && !mem_rsp_state_i;
  assign ex_valid = ex_live && ex_addr_i[31] && !ex_addr_i[30] && !ex_misaligned_i;
  assign mem_valid_o = mem_req_state_i || (mem_wait_state_i && mem_ready_i);
  assign drain_valid = drain_valid_i && !mem_rsp_state_i;

  always_comb begin
    unique case (mem_op_i)
      LSU_LR:        mem_dc_op = DC_LR;
      LSU_SC:        mem_dc_op = DC_SC;
      LSU_AMO:       mem_dc_op = DC_AMO;
      LSU_CBO_CLEAN: mem_dc_op = DC_CBO_CLEAN;
      LSU_CBO_FLUSH: mem_dc_op = DC_CBO_FLUSH;
      LSU_CBO_INVAL: mem_dc_op = DC_CBO_INVAL;
      default:       mem_dc_op = DC_LOAD;
    endcase
  end

  // The execute-stage load and its memory-stage retry carry the same payload.
  always_comb begin
    ex_req = '0;
    ex_req.op = DC_LOAD;
    ex_req.amo_op = ex_amo_op_i;
    ex_req.size = ex_size_i;
    ex_req.pma = ex_pma_i;
    ex_req.user = ex_user_i;
    ex_req.addr = ex_addr_i;
    ex_req.be = ex_be_i;

    mem_req = '0;
    mem_req.op = mem_dc_op;
    mem_req.amo_op = mem_amo_op_i;
    mem_req.size = mem_size_i;
    mem_req.pma = mem_pma_i;
    mem_req.user = mem_user_i;
    mem_req.reuse = mem_reuse_i;
    mem_req.addr = mem_addr_i;
    mem_req.be = mem_be_i;
    mem_req.wdata = ((mem_op_i == LSU_SC) || (mem_op_i == LSU_AMO)) ? mem_operand_i : '0;

    drain_req = '0;
    drain_req.op = DC_STORE;
    drain_req.amo_op = AMO_SWAP;
    drain_req.size = size_of_be(drain_be_i);
    drain_req.pma = pma_of({drain_word_i, 2'b00});
    drain_req.user = drain_user_i;
    drain_req.addr = {drain_word_i, 2'b00};
    drain_req.be = drain_be_i;
    drain_req.wdata = drain_data_i;
  end

  // A denial (late in the cycle) withdraws the request before the D-cache sees it; a flush
  // leaves it presented for that cycle with the D-cache's kill, which refuses it, so that a
  // request refused earlier is withdrawn only under the kill.
  ib_lsu_dc_sel #(
    .dc_req_t(dc_req_t)
  ) u_dc_sel (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .kill_i        (deny_now_i),
    .flush_i       (flush_i),
    .ex_live_i     (ex_live),
    .ex_valid_i    (ex_valid),
    .ex_req_i      (ex_req),
    .ex_presented_o(),
    .ex_granted_o  (ex_granted_o),
    .mem_valid_i   (mem_valid_o),
    .mem_req_i     (mem_req),
    .mem_granted_o (mem_granted_o),
    .drain_valid_i (drain_valid),
    .drain_req_i   (drain_req),
    .drain_ready_o (drain_ready_o),
    .dc_valid_o    (dc_valid_o),
    .dc_req_o      (dc_req_o),
    .dc_ready_i    (dc_ready_i)
  );

  // A D-cache load denied in MEM_DC_RSP before its response still owes that response: the
  // kill that drops it is registered and given in the load's MEM_RESPOND cycle, so the
  // D-cache's ready and response valid do not depend on the denial in its own cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spec_drop_q <= 1'b0;
      deny_kill_q <= 1'b0;
    end else begin
      spec_drop_q <= ex_granted_o && !ex_capture_i;
      deny_kill_q <= deny_wait_i && mem_rsp_state_i && !dc_rsp_valid_i;
    end
  end

  assign deny_kill_q_o = deny_kill_q;

  // Only a load (cached or uncached) can be flushed or denied while its response is
  // outstanding: every other D-cache operation was presented with nothing older able to trap.
  // A flush kills in its own cycle (also a request presented then), a denial one cycle later.
  assign dc_kill_o = (flush_i && (mem_rsp_state_i || mem_valid_o)) || deny_kill_q || spec_drop_q;

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  // A flush that withdraws a presented request kills it on the D-cache in the same cycle.
  a_dc_flush_kills :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    flush_i && dc_valid_o && !drain_ready_o |-> dc_kill_o || !mem_valid_o)
  else $error("ib_lsu_dc: a flushed request withdrawn without the kill");
  // The execute-stage load is never presented while a D-cache response is owed to the unit.
  a_dc_ex_not_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mem_rsp_state_i |-> !ex_granted_o)
  else $error("ib_lsu_dc: execute-stage load granted while a response is owed");
`endif

endmodule
