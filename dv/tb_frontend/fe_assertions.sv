// fe_assertions: concurrent assertions on the frontend's ports, from the specification.
//
// Decode handshake: slot 1 valid implies slot 0 valid; de_ready[1] implies de_ready[0]; an
// entry not taken stays (slot 0 holds, or slot 1 moves to slot 0 when only slot 0 was taken)
// unless a redirect flushes it; nothing is delivered in the two cycles after a redirect, whose
// PC is fetched in the first of them, and the redirect cycle raises icache_kill. Fetch ports:
// 8-byte aligned requests, ITCM addresses on the ITCM port and others on the I-cache port.
// Occupancy: the bytes fetched since the last redirect minus the bytes delivered stay within
// what the instruction queue, the realignment buffer and the two fetch stages can hold
// (checked while the testbench sets check_occupancy, i.e. while no taken prediction discards
// fetched bytes), and never below zero.
module fe_assertions #(
  parameter logic [31:0] ItcmBase = 32'h1000_0000,
  parameter int unsigned ItcmBytes = 128 * 1024,
  parameter int unsigned IqDepth = 6,
  parameter int unsigned RealignHalfwords = 8
) (
  fe_if vif
);
  import ib_if_pkg::*;

  localparam int FetchBytes = 8;
  // Queue and buffer contents, the blocks outstanding or in the I-cache response FIFO (one per
  // outstanding-fetch queue entry), and up to two blocks fetched behind a predicted-taken slot
  // before that slot is delivered (the testbench then stops the check)
  localparam int OccupancyBound = IqDepth * 4 + RealignHalfwords * 2 +
                                  (ib_frontend_pkg::FetchQueueDepth + 2) * FetchBytes;

  logic clk;
  logic rst_n;
  assign clk = vif.clk;
  assign rst_n = vif.rst_n;

  function automatic bit in_itcm(logic [31:0] addr);
    return (addr >= ItcmBase) && (addr < ItcmBase + ItcmBytes);
  endfunction

  // Bytes fetched ahead of decode since the last redirect (or reset)
  int ahead_bytes;
  int delivered_bytes;
  int granted_bytes;

  always_comb begin
    delivered_bytes = 0;
    for (int i = 0; i < 2; i++) begin
      if (vif.fe_valid[i] && vif.de_ready[i]) delivered_bytes += vif.fe_instr[i].rvc ? 2 : 4;
    end
    granted_bytes = 0;
    if (vif.itcm_req_valid && vif.itcm_req_ready) granted_bytes += FetchBytes;
    if (vif.icache_req_valid && vif.icache_req_ready) granted_bytes += FetchBytes;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_bytes <= -int'(vif.boot_addr[2:0]);
    end else if (vif.redirect_valid) begin
      ahead_bytes <= -int'(vif.redirect.pc[2:0]);
    end else begin
      ahead_bytes <= ahead_bytes + granted_bytes - delivered_bytes;
    end
  end

  property p_slot_order;
    @(posedge clk) disable iff (!rst_n) vif.fe_valid[1] |-> vif.fe_valid[0];
  endproperty
  a_slot_order :
  assert property (p_slot_order)
  else $error("fe_assertions: fe_valid[1] without fe_valid[0]");

  a_ready_order :
  assert property (@(posedge clk) disable iff (!rst_n) vif.de_ready[1] |-> vif.de_ready[0])
  else $error("fe_assertions: testbench drove de_ready[1] without de_ready[0]");

  a_head_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
    vif.fe_valid[0] && !vif.de_ready[0] && !vif.redirect_valid
    |=> vif.fe_valid[0] && (vif.fe_instr[0] == $past(
    vif.fe_instr[0]
  )))
  else $error("fe_assertions: head entry changed or dropped without being taken");

  a_slot1_moves :
  assert property (@(posedge clk) disable iff (!rst_n)
    vif.fe_valid[1] && vif.de_ready[0] && !vif.de_ready[1] && !vif.redirect_valid
    |=> vif.fe_valid[0] && (vif.fe_instr[0] == $past(
    vif.fe_instr[1]
  )))
  else $error("fe_assertions: slot 1 entry not at the head after slot 0 was taken");

  a_flush_after_redirect :
  assert property (@(posedge clk) disable iff (!rst_n)
    vif.redirect_valid |=> vif.fe_valid == 2'b00 ##1 vif.fe_valid == 2'b00)
  else $error("fe_assertions: delivery in one of the two cycles after a redirect");

  a_kill_on_redirect :
  assert property (@(posedge clk) disable iff (!rst_n) vif.redirect_valid |-> vif.icache_kill)
  else $error("fe_assertions: redirect without icache_kill");

  a_fetch_after_redirect :
  assert property (@(posedge clk) disable iff (!rst_n) vif.redirect_valid && in_itcm(
    vif.redirect.pc
  ) ##1 vif.fetch_enable |-> vif.itcm_req_valid && (vif.itcm_req.addr == {$past(
    vif.redirect.pc[31:3]
  ), 3'b000}))
  else $error("fe_assertions: redirect PC not fetched in the next cycle");

  a_itcm_req :
  assert property (@(posedge clk) disable iff (!rst_n)
    vif.itcm_req_valid |-> (vif.itcm_req.addr[2:0] == 3'b000) && in_itcm(
    vif.itcm_req.addr
  ))
  else $error("fe_assertions: ITCM request %08h not an aligned ITCM block", vif.itcm_req.addr);

  a_icache_req :
  assert property (@(posedge clk) disable iff (!rst_n)
    vif.icache_req_valid |-> (vif.icache_req.addr[2:0] == 3'b000) &&
                             !in_itcm(
    vif.icache_req.addr
  ))
  else
    $error(
      "fe_assertions: I-cache request %08h not an aligned block outside ITCM", vif.icache_req.addr
    );

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
    {vif.fe_valid, vif.itcm_req_valid, vif.icache_req_valid, vif.icache_kill}
  ))
  else $error("fe_assertions: unknown valid or kill");

  a_known_head :
  assert property (@(posedge clk) disable iff (!rst_n) vif.fe_valid[0] |-> !$isunknown(
    {vif.fe_instr[0].pc, vif.fe_instr[0].rvc, vif.fe_instr[0].fault, vif.fe_instr[0].bp.taken}
  ))
  else $error("fe_assertions: unknown fields in a valid entry");

  a_occupancy_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    vif.check_occupancy |-> (ahead_bytes <= OccupancyBound))
  else
    $error(
      "fe_assertions: %0d bytes fetched ahead of decode, bound %0d", ahead_bytes, OccupancyBound
    );

  a_occupancy_positive :
  assert property (@(posedge clk) disable iff (!rst_n)
    vif.check_occupancy |-> (ahead_bytes >= -FetchBytes))
  else $error("fe_assertions: more bytes delivered than fetched (%0d)", ahead_bytes);

endmodule
