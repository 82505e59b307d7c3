// ib_icache_prefetch: next-line prefetch chain of the I-cache.
//
// After a demand miss (demand_alloc_i), and after the first use of a prefetched line
// (pf_first_taken_i), the next lines (up to PfDepth) are probed one after the other: a pending
// probe (pf_pending_o, pf_line_o) reads the tags of its set when the cache grants it
// (pf_read_i); in the next cycle (pf_cmp_o) the shared tag compare says whether the arrays
// (hit_i) or a buffer (probe_buf_hit_i) hold the line; one that neither holds is allocated
// into a free buffer (pf_alloc_o) when two buffers are free. The chain stops at a 4 KiB
// boundary (the page, and the granule within which software places PMP regions for code), at
// the end of the Memory region, when no buffer is free, and at a maintenance walk.
// Latency: the first probe is pending in the cycle after its trigger. Handshakes: none.
module ib_icache_prefetch #(
  parameter  int unsigned PfDepth = 3,
  localparam int unsigned OffBits = 5,
  localparam int unsigned LineBits = 32 - OffBits
) (
  // Clock and reset
  input  logic                clk_i,
  input  logic                rst_ni,
  // Triggers
  input  logic                demand_alloc_i,     // a demand miss allocates a buffer
  input  logic [LineBits-1:0] lk_line_i,          // its line
  input  logic                lk_user_i,          // its privilege (U-mode fetch)
  input  logic                pf_first_taken_i,   // first use of a prefetched line
  input  logic [LineBits-1:0] buf_line_i,         // that line
  // Probe read and compare
  output logic                pf_pending_o,
  output logic [LineBits-1:0] pf_line_o,          // the pending probe's line (tag read)
  input  logic                pf_read_i,          // the tags are read for the probe
  output logic                pf_cmp_o,           // the tag arrays hold the probe's read
  output logic [LineBits-1:0] pf_cmp_line_o,      // its line (tag compare, buffer probe)
  input  logic                hit_i,              // the arrays hold the probed line
  input  logic                probe_buf_hit_i,    // a buffer holds it
  // Allocation
  input  logic                alloc_pf_ready_i,   // two buffers free
  input  logic                block_i,            // a demand miss or a walk goes first
  output logic                pf_alloc_o,
  output logic                pf_alloc_user_o,
  // Maintenance
  input  logic                maint_walk_i        // a walk is accepted: drop the chain
);
  import ib_pkg::*;

  localparam int unsigned PageLineBits = 12 - OffBits;
  localparam int unsigned LeftBits = 2;

  if (PfDepth > 3) begin : g_bad_depth
    $fatal(1, "ib_icache_prefetch: PfDepth must be at most 3, is %0d", PfDepth);
  end

  typedef logic [LineBits-1:0] line_t;

  logic                pf_pending_q;
  line_t               pf_line_q;
  logic                pf_user_q;
  logic                pf_cmp_q;
  line_t               pf_cmp_line_q;
  logic                pf_cmp_user_q;
  logic [LeftBits-1:0] pf_left_q;        // lines still to probe after the pending one
  logic [LeftBits-1:0] pf_cmp_left_q;
  logic                pf_trigger;
  line_t               pf_trigger_line;
  logic                pf_alloc;
  logic                pf_continue;
  line_t               pf_next_line;

  always_comb begin
    pf_trigger = 1'b0;
    pf_trigger_line = lk_line_i + line_t'(1);
    if (demand_alloc_i) begin
      pf_trigger = 1'b1;
    end else if (pf_first_taken_i) begin
      pf_trigger = 1'b1;
      pf_trigger_line = buf_line_i + line_t'(1);
    end
    if (!in_mem(
        {pf_trigger_line, {OffBits{1'b0}}}
      ) || pf_trigger_line[PageLineBits-1:0] == '0 || PfDepth == 0) begin
      pf_trigger = 1'b0;
    end
  end

  assign pf_alloc = pf_cmp_q && !hit_i && !probe_buf_hit_i && alloc_pf_ready_i && !block_i;
  assign pf_next_line = pf_cmp_line_q + line_t'(1);
  assign pf_continue = pf_cmp_q && pf_cmp_left_q != '0 &&
                       (hit_i || probe_buf_hit_i || pf_alloc) &&
                       in_mem({pf_next_line, {OffBits{1'b0}}}) &&
                       pf_next_line[PageLineBits-1:0] != '0;

  assign pf_pending_o = pf_pending_q;
  assign pf_line_o = pf_line_q;
  assign pf_cmp_o = pf_cmp_q;
  assign pf_cmp_line_o = pf_cmp_line_q;
  assign pf_alloc_o = pf_alloc;
  assign pf_alloc_user_o = pf_cmp_user_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pf_pending_q <= 1'b0;
      pf_cmp_q <= 1'b0;
    end else begin
      if (pf_trigger || pf_continue) begin
        pf_pending_q <= 1'b1;
      end else if (pf_read_i || maint_walk_i) begin
        pf_pending_q <= 1'b0;
      end
      pf_cmp_q <= pf_read_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pf_trigger) begin
      pf_line_q <= pf_trigger_line;
      pf_user_q <= lk_user_i;
      pf_left_q <= LeftBits'(PfDepth - 1);
    end else if (pf_continue) begin
      pf_line_q <= pf_next_line;
      pf_user_q <= pf_cmp_user_q;
      pf_left_q <= pf_cmp_left_q - LeftBits'(1);
    end
    if (pf_read_i) begin
      pf_cmp_line_q <= pf_line_q;
      pf_cmp_user_q <= pf_user_q;
      pf_cmp_left_q <= pf_left_q;
    end
  end

`ifndef SYNTHESIS
  // verilog_format: off  (keeps the assertions laid out by hand)
  // A probe is read only while pending; an allocation only from a compare.
  a_read_pending : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                    pf_read_i |-> pf_pending_q);
  a_alloc_cmp : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                 pf_alloc |-> pf_cmp_q);
  // The chain never crosses a 4 KiB boundary.
  a_page : assert property (@(posedge clk_i) disable iff (!rst_ni)
                            pf_continue |-> pf_next_line[LineBits-1:PageLineBits] ==
                                            pf_cmp_line_q[LineBits-1:PageLineBits]);
  // verilog_format: on
`endif

endmodule
