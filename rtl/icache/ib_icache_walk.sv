// ib_icache_walk: tag walk, maintenance handshake and parity invalidation of the I-cache.
//
// The walk clears every way of a range of sets, one set a cycle: all sets after reset (then
// init_done_o rises), all sets for an invalidate or flush of the whole cache, one set for an
// invalidate or flush of one address. A clean has nothing to do and is done in the next cycle.
// maint_done_o pulses in the cycle after the last set of a maintenance walk. A parity
// invalidation (inval_req_i, one way of one set) is held while a walk owns the arrays, so that
// a walk accepted in the cycle of the error does not drop it; it is written after the walk.
// Latency: the walk starts in the cycle after acceptance. Handshakes: maint_req valid/ready,
// maint_req_ready_o high when no walk runs after the initial one.
module ib_icache_walk #(
  parameter int unsigned  Sets = 256,
  parameter int unsigned  Ways = 4,
  parameter type          maint_req_t = ib_if_pkg::ib_maint_req_t,
  localparam int unsigned SetBits = $clog2(Sets),
  localparam int unsigned OffBits = 5,
  localparam int unsigned LineBits = 32 - OffBits,
  localparam int unsigned WaysBits = (Ways > 1) ? $clog2(Ways) : 1
) (
  // Clock and reset
  input  logic                clk_i,
  input  logic                rst_ni,
  // Maintenance requests
  input  logic                maint_req_valid_i,
  input  maint_req_t          maint_req_i,
  output logic                maint_req_ready_o,
  output logic                maint_done_o,
  output logic                maint_walk_o,        // a walk is accepted this cycle
  // Line-fill buffers to discard with the accepted walk
  output logic                discard_all_o,
  output logic                discard_line_valid_o,
  output logic [LineBits-1:0] discard_line_o,
  // Walk state: tags of every way of walk_set_o are written invalid while walk_active_o
  output logic                walk_active_o,
  output logic [SetBits-1:0]  walk_set_o,
  output logic                init_done_o,         // the walk after reset has finished
  // Parity invalidation of one way
  input  logic                inval_req_i,
  input  logic [SetBits-1:0]  inval_req_set_i,
  input  logic [WaysBits-1:0] inval_req_way_i,
  output logic                inval_valid_o,       // owns the tag port unless a walk runs
  output logic [SetBits-1:0]  inval_set_o,
  output logic [WaysBits-1:0] inval_way_o
);
  import ib_if_pkg::*;

  if (Sets < 2) begin : g_bad_sets
    $fatal(1, "ib_icache_walk: Sets must be at least 2, is %0d", Sets);
  end

  typedef logic [SetBits-1:0] set_t;

  logic walk_active_q;
  set_t walk_set_q;
  set_t walk_last_q;
  logic walk_maint_q;
  logic init_done_q;
  logic maint_done_q;
  logic maint_accept;
  logic maint_walk;
  logic inval_valid_q;
  set_t inval_set_q;
  logic [WaysBits-1:0] inval_way_q;

  assign maint_req_ready_o = init_done_q && !walk_active_q;
  assign maint_accept = maint_req_valid_i && maint_req_ready_o;
  assign maint_walk = maint_accept && maint_req_i.op != MAINT_CLEAN;
  assign maint_walk_o = maint_walk;
  assign discard_all_o = maint_walk && maint_req_i.all;
  assign discard_line_valid_o = maint_walk && !maint_req_i.all;
  assign discard_line_o = maint_req_i.addr[31:OffBits];
  assign maint_done_o = maint_done_q;
  assign walk_active_o = walk_active_q;
  assign walk_set_o = walk_set_q;
  assign init_done_o = init_done_q;
  assign inval_valid_o = inval_valid_q;
  assign inval_set_o = inval_set_q;
  assign inval_way_o = inval_way_q;

  // Fetch-block offsets of the maintenance address are not used.
  logic unused_addr;
  assign unused_addr = ^maint_req_i.addr[OffBits-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_active_q <= 1'b1;  // the tag walk after reset
      walk_set_q <= '0;
      walk_last_q <= set_t'(Sets - 1);
      walk_maint_q <= 1'b0;
      init_done_q <= 1'b0;
      maint_done_q <= 1'b0;
    end else begin
      maint_done_q <= 1'b0;
      if (walk_active_q) begin
        walk_set_q <= walk_set_q + set_t'(1);
        if (walk_set_q == walk_last_q) begin
          walk_active_q <= 1'b0;
          walk_maint_q <= 1'b0;
          init_done_q <= 1'b1;
          maint_done_q <= walk_maint_q;
        end
      end else if (maint_walk) begin
        walk_active_q <= 1'b1;
        walk_maint_q <= 1'b1;
        walk_set_q <= maint_req_i.all ? '0 : maint_req_i.addr[OffBits+:SetBits];
        walk_last_q <= maint_req_i.all ? set_t'(Sets - 1) : maint_req_i.addr[OffBits+:SetBits];
      end else if (maint_accept) begin
        maint_done_q <= 1'b1;  // clean: an I-cache holds no dirty data
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inval_valid_q <= 1'b0;
    end else begin
      // Held while a walk owns the port (a walk accepted in the cycle of the error starts
      // first); the invalidation is written after it.
      inval_valid_q <= inval_req_i || (inval_valid_q && walk_active_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (inval_req_i) begin
      inval_set_q <= inval_req_set_i;
      inval_way_q <= inval_req_way_i;
    end
  end

`ifndef SYNTHESIS
  // verilog_format: off  (keeps the assertions laid out by hand)
  // A parity invalidation is never overwritten before it is written.
  a_inval_kept : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                  inval_req_i |-> !(inval_valid_q && walk_active_q));
  // Maintenance handshake: done follows an accepted request.
  a_done_after_req : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                      maint_done_q |-> $past(walk_active_q && walk_maint_q) ||
                                                       $past(maint_accept));
  // No request is accepted while a walk runs.
  a_no_accept_in_walk : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                         maint_accept |-> !walk_active_q);
  // verilog_format: on
`endif

endmodule
