// ib_lsu_dc_sel: selection of the load-store unit's requests on the D-cache port.
//
// Requesters, highest priority first: a locked drain (a store-buffer drain that was presented
// and refused; it keeps the port until granted), the memory-stage operation (a load retry,
// uncached load, LR, SC, AMO, cbo or device load), a forced drain (the committed head has
// waited DrainForceWait cycles), the drain while no load is in execute (ex_live_i), and the
// execute-stage load (an aligned load of Memory). The execute-stage load is speculative: it is
// presented from the address alone, only while the D-cache is ready (dc_ready_i comes from its
// registers), so it is never refused; the load-store unit drops the response of one that did
// not leave execute with the D-cache's kill. Which request is presented, and the selects of the
// payload, come from registers. kill_i (a PMP or trigger denial late in the cycle) gates only
// the valid and the grants of the memory-stage and execute-stage requests, never the selects or
// the payload; flush_i (a trap or interrupt) gates the grants and the execute-stage valid, and
// leaves the memory-stage request presented in its cycle, when the load-store unit kills it on
// the D-cache, which refuses it; the drain does not take the port in a cycle that the memory
// stage would have. A refused request is presented again unchanged in the next cycle, except
// that of a killed or flushed memory-stage operation.
// Latency: combinational; the drain's wait counter and lock update at the clock edge.
// Handshakes: valid/ready on the D-cache port; drain valid/ready towards the store buffer.
module ib_lsu_dc_sel #(
  parameter type dc_req_t = ib_if_pkg::ib_dc_req_t
) (
  // ---------------------------------------------------------------- clock and reset
  input  logic    clk_i,             // core clock
  input  logic    rst_ni,            // asynchronous reset, active low
  input  logic    kill_i,            // the memory-stage operation is denied
  input  logic    flush_i,           // it is flushed (the D-cache is killed in this cycle)
  // ---------------------------------------------------------------- execute-stage load
  input  logic    ex_live_i,         // a load is in execute (registers)
  input  logic    ex_valid_i,        // an aligned load of Memory is in execute
  input  dc_req_t ex_req_i,
  output logic    ex_presented_o,    // it requests the port now
  output logic    ex_granted_o,      // and is granted
  // ---------------------------------------------------------------- memory-stage operation
  input  logic    mem_valid_i,
  input  dc_req_t mem_req_i,
  output logic    mem_granted_o,
  // ---------------------------------------------------------------- store-buffer head
  input  logic    drain_valid_i,     // committed head with the D-cache port as target
  input  dc_req_t drain_req_i,
  output logic    drain_ready_o,     // the head is granted
  // ---------------------------------------------------------------- D-cache port
  output logic    dc_valid_o,
  output dc_req_t dc_req_o,
  input  logic    dc_ready_i
);
  // Cycles the committed head may wait behind execute-stage loads before it goes first.
  localparam int unsigned DrainForceWait = 16;
  localparam int unsigned DrainWaitBits = $clog2(DrainForceWait + 1);

  typedef logic [DrainWaitBits-1:0] drain_wait_t;

  logic        sel_mem;
  logic        sel_ex;
  logic        sel_drain;
  logic        drain_first;      // the head goes before the memory stage or the execute stage
  drain_wait_t drain_wait_q;     // cycles the committed head has waited
  drain_wait_t drain_wait_d;
  logic        drain_force_q;    // drain_wait_q is at DrainForceWait
  logic        drain_force_d;
  logic        drain_lock_q;     // the head is held on the port until granted
  logic        drain_lock_d;

  // ---------------------------------------------------------------- selection
  always_comb begin
    drain_first = drain_valid_i && (drain_force_q || drain_lock_q);
    sel_mem = mem_valid_i && !(drain_valid_i && drain_lock_q);
    sel_drain = drain_valid_i && !sel_mem && (drain_first || !ex_live_i);
    sel_ex = ex_valid_i && dc_ready_i && !mem_valid_i && !sel_drain;
  end

  // The payload is selected from registers: the execute-stage load only where neither the
  // memory stage nor a drain is presented.
  always_comb begin
    dc_valid_o = (sel_mem && !kill_i) || (sel_ex && !kill_i && !flush_i) || sel_drain;
    if (sel_mem) begin
      dc_req_o = mem_req_i;
    end else if (sel_drain) begin
      dc_req_o = drain_req_i;
    end else begin
      dc_req_o = ex_req_i;
    end
  end

  assign ex_presented_o = sel_ex && !kill_i && !flush_i;
  assign ex_granted_o = sel_ex && !kill_i && !flush_i && dc_ready_i;
  assign mem_granted_o = sel_mem && !kill_i && !flush_i && dc_ready_i;
  assign drain_ready_o = sel_drain && dc_ready_i;

  // ---------------------------------------------------------------- drain wait and lock
  // The wait counts every cycle the committed head is not granted (saturating); the lock
  // starts in a cycle in which the drain itself was presented and refused.
  always_comb begin
    drain_wait_d = drain_wait_q;
    if (!drain_valid_i || drain_ready_o) begin
      drain_wait_d = '0;
    end else if (drain_wait_q != drain_wait_t'(DrainForceWait)) begin
      drain_wait_d = drain_wait_q + drain_wait_t'(1);
    end
    drain_force_d = (drain_wait_d == drain_wait_t'(DrainForceWait));
    drain_lock_d = drain_valid_i && !drain_ready_o && (drain_lock_q || sel_drain);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_wait_q <= '0;
      drain_force_q <= 1'b0;
      drain_lock_q <= 1'b0;
    end else begin
      drain_wait_q <= drain_wait_d;
      drain_force_q <= drain_force_d;
      drain_lock_q <= drain_lock_d;
    end
  end

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  // A request not granted is presented again unchanged unless its operation is killed.
  a_dc_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dc_valid_o && !dc_ready_i && !kill_i && !flush_i |=>
    kill_i || flush_i || (dc_valid_o && $stable(
    dc_req_o
  )));
  // A refused drain keeps the port until granted.
  a_dc_drain_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sel_drain && !dc_ready_i |=> sel_drain);
  // The execute-stage load is never refused.
  a_dc_ex_granted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sel_ex |-> dc_ready_i);
  a_dc_one_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({sel_mem, sel_ex, sel_drain}));
  a_dc_req_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dc_valid_o |-> !$isunknown(
    {dc_req_o.op, dc_req_o.addr, dc_req_o.be, dc_req_o.pma}
  ));
`endif

endmodule
