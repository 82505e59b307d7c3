// ib_sync_2ff: two-flop synchronizer, one per bit, into the clk_i domain.
//
// For level signals or gray-coded multi-bit values only (at most one bit changes between two
// source updates); a binary bus through this cell can be captured torn.
// Latency: two to three cycles of clk_i from a change of d_i.
// Handshakes: none. Both flops reset to ResetValue, so after a reset of this domain alone q_o
// shows ResetValue, not the source, for two edges: a user that must not act on that carries
// a constant 1 in one more bit (ResetValue 0 there), which reads 1 once every bit is sampled.
// A level shorter than a clk_i period may be missed; the source holds what must be seen.
// No assertion: input stability cannot be checked in the destination domain (a gray-coded
// source may step several times between two edges); the source checks it (ib_fifo_async).
module ib_sync_2ff #(
  parameter int unsigned      Width = 1,
  parameter logic [Width-1:0] ResetValue = '0
) (
  input  logic             clk_i,   // destination clock
  input  logic             rst_ni,  // destination reset, asynchronous, active low
  input  logic [Width-1:0] d_i,     // asynchronous input
  output logic [Width-1:0] q_o      // synchronized output
);
  if (Width < 1) begin : g_bad_width
    $fatal(1, "ib_sync_2ff: Width must be at least 1, is %0d", Width);
  end

  logic [Width-1:0] meta_q;   // first stage, may go metastable
  logic [Width-1:0] sync_q;   // second stage

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q <= ResetValue;
      sync_q <= ResetValue;
    end else begin
      meta_q <= d_i;
      sync_q <= meta_q;
    end
  end

  assign q_o = sync_q;

endmodule
