// ib_rst_sync_guard: reset synchronizer of a reset domain that shares its clock with a domain
// it does not reset, with synchronous assertion and a guard for the crossings between them.
//
// req_ni (asynchronous level) passes two flops; rst_no then asserts and releases only at a
// rising edge of clk_i, so the flops it resets change only at clock edges. guard_no (a flop)
// asserts one edge before rst_no and releases one edge after it; the other domain closes the
// ports the reset domain drives with it, so no flop cleared by rst_no reaches them. run_o (a
// flop output for data inputs only; synthesis may share the flop with rst_no's) equals rst_no
// at every edge; the other domain masks with it the inputs it still takes from the reset
// domain, so it samples them up to the edge that clears them and never their clear.
// rst_ni (that other domain's reset) asserts all three at once. Once asserted, rst_no lasts at
// least Stages cycles. A request shorter than a clk_i period may be missed: hold it longer.
// Latency: request to guard_no three edges, to rst_no and run_o four; release of the request
// to rst_no and run_o Stages + 3 edges, to guard_no Stages + 4 (one more when the first flop
// misses the change). Handshakes: none.
module ib_rst_sync_guard #(
  parameter int unsigned Stages = 2
) (
  input  logic clk_i,     // clock of both domains
  input  logic rst_ni,    // reset of the domain that keeps running, asynchronous, active low
  input  logic req_ni,    // reset request, asynchronous level, active low
  output logic rst_no,    // reset of the domain, active low, asserted and released on clk_i
  output logic guard_no,  // low from one edge before rst_no asserts to one edge after release
  output logic run_o      // high while rst_no is high: a flop copy for the other domain's logic
);
  if (Stages < 2) begin : g_bad_stages
    $fatal(1, "ib_rst_sync_guard: Stages must be at least 2, is %0d", Stages);
  end

  logic [1:0]        req_sync_q;  // the request through two flops (the first may go metastable)
  logic              req_ok;      // no reset requested (synchronized)
  logic              early_q;     // the synchronized request, one edge later: clears the chain
  logic              guard_q;
  logic [Stages-1:0] rst_q;       // release chain: the flops leave reset Stages edges later
  logic              run_q;       // the chain's last flop again, for data inputs

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_sync_q <= '0;
    end else begin
      req_sync_q <= {req_sync_q[0], req_ni};
    end
  end

  assign req_ok = req_sync_q[1];

  // The guard falls with early_q, one edge before the chain clears, and rises one edge after
  // the chain has released: early_q in the condition keeps it low for a request of one cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      early_q <= 1'b0;
      guard_q <= 1'b0;
    end else begin
      early_q <= req_ok;
      guard_q <= req_ok && early_q && rst_q[Stages-1];
    end
  end

  // The chain is cleared through its data input, so rst_no changes only at a clock edge.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rst_q <= '0;
    end else if (!early_q) begin
      rst_q <= '0;
    end else begin
      rst_q <= {rst_q[Stages-2:0], 1'b1};
    end
  end

  // The copy takes the last flop's next value, so it changes at the same edges; it drives data
  // inputs of the other domain only, never a flop's clear (a synthesis tool may merge the two
  // flops: the paths from it to those inputs are timed as data either way).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else if (!early_q) begin
      run_q <= 1'b0;
    end else begin
      run_q <= rst_q[Stages-2];
    end
  end

  assign rst_no = rst_q[Stages-1];
  assign guard_no = guard_q;
  assign run_o = run_q;

`ifndef SYNTHESIS
  // verilog_format: off  (keeps the assertions laid out by hand)
  // The guard covers the reset with one edge to spare on each side: it falls at least one
  // edge before the reset asserts and rises at least one edge after the reset releases.
  a_guard_before : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                    $fell(rst_no) |-> $past(!guard_no));
  a_guard_after : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                   $rose(guard_no) |-> $past(rst_no));
  a_guard_covers : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                    !rst_no |-> !guard_no);
  // A synchronized request reaches the guard at the next edge and the reset one edge later.
  a_guard_follows : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                     !req_ok |=> !guard_no);
  a_reset_follows : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                     !req_ok |=> ##1 !rst_no);
  // Once asserted, the reset lasts Stages cycles at least.
  a_reset_length : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                    $fell(rst_no) |-> !rst_no [*Stages]);
  // Release comes Stages edges after the chain's clear ends.
  a_release_delay : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                     $rose(rst_no) |-> $past(early_q, Stages));
  // The copy equals the reset at every edge: it falls at the edge that asserts the reset and
  // rises at the edge that releases it.
  a_run_copy : assert property (@(posedge clk_i) disable iff (!rst_ni) run_o == rst_no);
  // verilog_format: on
`endif

endmodule
