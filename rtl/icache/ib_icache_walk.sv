// ib_icache_walk: tag walk, maintenance handshake and parity invalidation of the I-cache.
//
// The walk clears every way of a range of sets, one set a cycle: all sets after reset (then
// init_done_o rises), the sets of a whole-cache invalidate or flush, one set for an
// invalidate or flush of one address. A clean has nothing to do and is done in the next cycle.
// maint_done_o pulses in the cycle after the last set of a maintenance walk. A whole-cache
// walk begins at set 0, or with maint_resume_i high at acceptance at the set after the last
// one cleared by the previous whole-cache walk (resume_set_q; Sets when that walk finished:
// nothing is left and done follows in the next cycle). maint_abort_i stops a whole-cache walk
// after the set of the cycle it is seen in (every attempt clears at least one set);
// maint_stopped_o then pulses instead of maint_done_o. Every accepted whole-cache request,
// resumed or not, discards every line-fill buffer; it is accepted only when no refill line is
// being written or waits to be (wr_pending_i), so a line write is never cut short where a
// stopped walk would leave the old tag over new blocks. A parity invalidation (inval_req_i,
// one way of one set) is held while a walk owns the arrays and written after it.
// Latency: the walk starts in the cycle after acceptance. Handshakes: maint_req valid/ready,
// maint_req_ready_o high when no walk runs after the initial one (and for a whole-cache
// request no line write is pending); one done or stopped pulse per accepted request.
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
  input  logic                maint_abort_i,       // stop a whole-cache walk after this set
  input  logic                maint_resume_i,      // whole cache: begin at resume_set_q
  output logic                maint_stopped_o,     // pulse: the walk stopped, not done
  output logic                maint_walk_o,        // a walk is accepted this cycle
  input  logic                wr_pending_i,        // a refill line is written or waits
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
  if ((1 << SetBits) != Sets) begin : g_bad_pow2
    $fatal(1, "ib_icache_walk: Sets must be a power of two, is %0d", Sets);
  end

  localparam int unsigned ResumeBits = SetBits + 1;  // 0 .. Sets

  typedef logic [SetBits-1:0] set_t;
  typedef logic [ResumeBits-1:0] resume_t;

  logic    walk_active_q;
  set_t    walk_set_q;
  set_t    walk_last_q;
  logic    walk_maint_q;
  logic    walk_all_q;      // the running walk is a whole-cache maintenance walk
  logic    init_done_q;
  logic    maint_done_q;
  logic    stopped_q;
  resume_t resume_set_q;    // the set after the last one the last whole-cache walk cleared
  logic    maint_accept;
  logic    maint_walk;
  logic    resume_empty;    // a resumed request finds nothing left to walk
  set_t    first_set;
  logic    stop_walk;
  logic    inval_valid_q;
  set_t    inval_set_q;
  logic [WaysBits-1:0] inval_way_q;

  assign maint_req_ready_o = init_done_q && !walk_active_q && !(maint_req_i.all && wr_pending_i);
  assign maint_accept = maint_req_valid_i && maint_req_ready_o;
  assign maint_walk = maint_accept && maint_req_i.op != MAINT_CLEAN;
  assign maint_walk_o = maint_walk;
  assign discard_all_o = maint_walk && maint_req_i.all;
  assign discard_line_valid_o = maint_walk && !maint_req_i.all;
  assign discard_line_o = maint_req_i.addr[31:OffBits];
  assign maint_done_o = maint_done_q;
  assign maint_stopped_o = stopped_q;
  assign walk_active_o = walk_active_q;
  assign walk_set_o = walk_set_q;
  assign init_done_o = init_done_q;
  assign inval_valid_o = inval_valid_q;
  assign inval_set_o = inval_set_q;
  assign inval_way_o = inval_way_q;

  assign resume_empty = maint_resume_i && resume_set_q == resume_t'(Sets);
  assign first_set = maint_resume_i ? resume_set_q[SetBits-1:0] : '0;
  // Stop after the set of this cycle; on the last set the walk finishes instead.
  assign stop_walk = walk_active_q && walk_maint_q && walk_all_q && maint_abort_i &&
                     walk_set_q != walk_last_q;

  // Fetch-block offsets of the maintenance address are not used.
  logic unused_addr;
  assign unused_addr = ^maint_req_i.addr[OffBits-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_active_q <= 1'b1;  // the tag walk after reset
      walk_set_q <= '0;
      walk_last_q <= set_t'(Sets - 1);
      walk_maint_q <= 1'b0;
      walk_all_q <= 1'b0;
      init_done_q <= 1'b0;
      maint_done_q <= 1'b0;
      stopped_q <= 1'b0;
    end else begin
      maint_done_q <= 1'b0;
      stopped_q <= 1'b0;
      if (walk_active_q) begin
        walk_set_q <= walk_set_q + set_t'(1);
        if (walk_set_q == walk_last_q) begin
          walk_active_q <= 1'b0;
          walk_maint_q <= 1'b0;
          walk_all_q <= 1'b0;
          init_done_q <= 1'b1;
          maint_done_q <= walk_maint_q;
        end else if (stop_walk) begin
          walk_active_q <= 1'b0;
          walk_maint_q <= 1'b0;
          walk_all_q <= 1'b0;
          stopped_q <= 1'b1;
        end
      end else if (maint_walk && maint_req_i.all && resume_empty) begin
        maint_done_q <= 1'b1;  // the resumed walk had cleared every set
      end else if (maint_walk) begin
        walk_active_q <= 1'b1;
        walk_maint_q <= 1'b1;
        walk_all_q <= maint_req_i.all;
        walk_set_q <= maint_req_i.all ? first_set : maint_req_i.addr[OffBits+:SetBits];
        walk_last_q <= maint_req_i.all ? set_t'(Sets - 1) : maint_req_i.addr[OffBits+:SetBits];
      end else if (maint_accept) begin
        maint_done_q <= 1'b1;  // clean: an I-cache holds no dirty data
      end
    end
  end

  // Progress of whole-cache walks, for a resumed request. The walk after reset leaves Sets.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resume_set_q <= resume_t'(Sets);
    end else if (walk_active_q && walk_all_q && walk_set_q == walk_last_q) begin
      resume_set_q <= resume_t'(Sets);
    end else if (stop_walk) begin
      resume_set_q <= resume_t'(walk_set_q) + resume_t'(1);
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
  // A stop ends a whole-cache maintenance walk that saw the abort, never with a done.
  a_stop_after_abort : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                        stopped_q |-> $past(walk_active_q && walk_all_q &&
                                                            walk_maint_q && maint_abort_i) &&
                                                      !maint_done_q);
  // A whole-cache walk never starts beside a line write (none is cut short).
  a_whole_no_write : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                      maint_walk && maint_req_i.all |-> !wr_pending_i);
  // A stopped walk leaves a set to resume from inside the cache.
  a_resume_in_range : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                       stopped_q |-> resume_set_q != resume_t'(0) &&
                                                     resume_set_q < resume_t'(Sets));
  // verilog_format: on
`endif

endmodule
