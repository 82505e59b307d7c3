// ib_irq_stack: the interrupt controller's nesting stack, one entry per priority level.
//
// A shift-register stack: entry 0 is the top, so the top entry the core restores on mret is a
// register output with no read multiplexer. push_i shifts every entry down and writes the new
// top; pop_i shifts every entry up. Push and pop never come in the same cycle; a push to a
// full stack or a pop of an empty one is an error (assertions): the controller pushes only
// with a rising level, so at most Depth entries are in use.
// Latency: the new top is visible in the cycle after push_i or pop_i. No handshakes.
module ib_irq_stack #(
  parameter int unsigned Depth = 7,
  parameter type entry_t = logic
) (
  // Clock and reset
  input  logic                       clk_i,
  input  logic                       rst_ni,
  // Push and pop
  input  logic                       push_i,
  input  entry_t                     push_entry_i,
  input  logic                       pop_i,
  // Top of stack and fill level
  output logic                       top_valid_o,   // not empty
  output entry_t                     top_o,
  output logic [$clog2(Depth+1)-1:0] depth_o
);
  localparam int unsigned CountBits = $clog2(Depth + 1);

  if (Depth < 1) begin : g_bad_depth
    $fatal(1, "ib_irq_stack: Depth must be at least 1, is %0d", Depth);
  end

  entry_t [Depth-1:0]   entry_q;
  logic [CountBits-1:0] depth_q;

  // Fill level (control state, reset)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      depth_q <= '0;
    end else if (push_i) begin
      depth_q <= depth_q + CountBits'(1);
    end else if (pop_i) begin
      depth_q <= depth_q - CountBits'(1);
    end
  end

  // Entries (datapath, written on push and pop only)
  always_ff @(posedge clk_i) begin
    if (push_i) begin
      entry_q[0] <= push_entry_i;
      for (int unsigned k = 1; k < Depth; k++) begin
        entry_q[k] <= entry_q[k-1];
      end
    end else if (pop_i) begin
      for (int unsigned k = 0; k + 1 < Depth; k++) begin
        entry_q[k] <= entry_q[k+1];
      end
    end
  end

  assign top_valid_o = (depth_q != '0);
  assign top_o = entry_q[0];
  assign depth_o = depth_q;

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> (depth_q < CountBits'(Depth)))
  else $error("ib_irq_stack: push to a full stack");
  a_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> (depth_q != '0))
  else $error("ib_irq_stack: pop of an empty stack");
  a_not_both :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(push_i && pop_i))
  else $error("ib_irq_stack: push and pop in one cycle");
`endif

endmodule
