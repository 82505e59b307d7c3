// ib_icache_walk: tag walk, maintenance handshake and parity invalidation of the I-cache.
//
// The walk clears every way of one set a cycle: one set for an invalidate or flush of one
// address; for a whole-cache walk (after reset, invalidate or flush) the sets of todo_q, a mask
// with one bit per set, lowest first. A clean has nothing to do and is done in the next cycle.
// A fresh whole-cache walk sets todo_q to all ones; with maint_resume_i high at acceptance
// it walks the sets left in todo_q (none left: done in the next cycle). A walked set's bit
// clears; a refill write into the arrays (line_wr_i) sets its set's bit, so a set outside
// todo_q holds no valid line. maint_abort_i stops a whole-cache walk after the set of the cycle
// it is seen in (every attempt clears at least one set; todo_q keeps the rest); maint_stopped_o
// then pulses instead of maint_done_o, which pulses in the cycle after the last set. Every
// accepted whole-cache request discards every line-fill buffer; it is accepted only when no
// refill line is being written or waits to be (wr_pending_i). The next set comes from
// registers only (todo_q, walk_set_q) through ib_find_first. A parity invalidation
// (inval_req_i, one way of one set) is held while a walk owns the arrays and written after it.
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
  input  logic                maint_resume_i,      // whole cache: walk the sets left in todo_q
  output logic                maint_stopped_o,     // pulse: the walk stopped, not done
  output logic                maint_walk_o,        // a walk is accepted this cycle
  input  logic                wr_pending_i,        // a refill line is written or waits
  // Refill writes into the arrays, for the walk record
  input  logic                line_wr_i,           // a line-fill buffer writes a block
  input  logic [SetBits-1:0]  line_wr_set_i,       // ... into this set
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

  typedef logic [SetBits-1:0] set_t;
  typedef logic [Sets-1:0] set_mask_t;

  logic      walk_active_q;
  set_t      walk_set_q;
  logic      walk_maint_q;
  logic      walk_all_q;      // the running walk is a whole-cache maintenance walk
  logic      walk_todo_q;     // the running walk visits the sets of todo_q (reset or whole)
  logic      init_done_q;
  logic      maint_done_q;
  logic      stopped_q;
  set_mask_t todo_q;          // sets a resumed whole-cache walk must still clear
  logic      maint_accept;
  logic      maint_walk;
  logic      whole_walk;      // a whole-cache walk is accepted this cycle
  logic      resume_empty;    // a resumed request finds nothing left to walk
  logic      stop_walk;
  logic      last_set;        // the set of this cycle ends the walk
  logic      inval_valid_q;
  set_t      inval_set_q;
  logic [WaysBits-1:0] inval_way_q;

  assign maint_req_ready_o = init_done_q && !walk_active_q && !(maint_req_i.all && wr_pending_i);
  assign maint_accept = maint_req_valid_i && maint_req_ready_o;
  assign maint_walk = maint_accept && maint_req_i.op != MAINT_CLEAN;
  assign whole_walk = maint_walk && maint_req_i.all;
  assign maint_walk_o = maint_walk;
  assign discard_all_o = whole_walk;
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

  // Fetch-block offsets of the maintenance address are not used.
  logic unused_addr;
  assign unused_addr = ^maint_req_i.addr[OffBits-1:0];

  // ---------------------------------------------------------------- next set
  // From registers only: the lowest set of todo_q other than the one walked in this cycle
  // (while no walk runs: the lowest set of todo_q, the first set of a resumed walk).
  set_mask_t walk_set_bit;
  set_mask_t todo_rest;
  logic      next_found;
  set_t      next_set;

  assign walk_set_bit = set_mask_t'(walk_active_q) << walk_set_q;
  assign todo_rest = todo_q & ~walk_set_bit;

  ib_find_first #(
    .Width(Sets)
  ) u_next_set (
    .bits_i (todo_rest),
    .found_o(next_found),
    .idx_o  (next_set)
  );

  assign resume_empty = maint_resume_i && !next_found;
  assign last_set = !walk_todo_q || !next_found;
  // Stop after the set of this cycle; on the last set the walk finishes instead.
  assign stop_walk = walk_active_q && walk_maint_q && walk_all_q && maint_abort_i && !last_set;

  // ---------------------------------------------------------------- walk
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_active_q <= 1'b1;  // the tag walk after reset, of every set (todo_q all ones)
      walk_set_q <= '0;
      walk_maint_q <= 1'b0;
      walk_all_q <= 1'b0;
      walk_todo_q <= 1'b1;
      init_done_q <= 1'b0;
      maint_done_q <= 1'b0;
      stopped_q <= 1'b0;
    end else begin
      maint_done_q <= 1'b0;
      stopped_q <= 1'b0;
      if (walk_active_q) begin
        walk_set_q <= next_set;
        if (last_set) begin
          walk_active_q <= 1'b0;
          walk_maint_q <= 1'b0;
          walk_all_q <= 1'b0;
          walk_todo_q <= 1'b0;
          init_done_q <= 1'b1;
          maint_done_q <= walk_maint_q;
        end else if (stop_walk) begin
          walk_active_q <= 1'b0;
          walk_maint_q <= 1'b0;
          walk_all_q <= 1'b0;
          walk_todo_q <= 1'b0;
          stopped_q <= 1'b1;
        end
      end else if (whole_walk && resume_empty) begin
        maint_done_q <= 1'b1;  // the resumed walk had cleared every set
      end else if (whole_walk) begin
        walk_active_q <= 1'b1;
        walk_maint_q <= 1'b1;
        walk_all_q <= 1'b1;
        walk_todo_q <= 1'b1;
        walk_set_q <= maint_resume_i ? next_set : '0;
      end else if (maint_walk) begin
        walk_active_q <= 1'b1;
        walk_maint_q <= 1'b1;
        walk_all_q <= 1'b0;
        walk_todo_q <= 1'b0;
        walk_set_q <= maint_req_i.addr[OffBits+:SetBits];
      end else if (maint_accept) begin
        maint_done_q <= 1'b1;  // clean: an I-cache holds no dirty data
      end
    end
  end

  // ---------------------------------------------------------------- walk record
  // A fresh whole-cache walk must visit every set; a visited set's bit clears in the cycle its
  // tags are written invalid; a refill block write sets its set's bit. No refill writes while
  // a walk runs, and a whole-cache walk is accepted only without a pending write, so a clear
  // and a set never meet in one cycle.
  set_mask_t todo_clr;
  set_mask_t todo_set;

  assign todo_clr = (walk_active_q && walk_todo_q) ? walk_set_bit : '0;
  assign todo_set = set_mask_t'(line_wr_i) << line_wr_set_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      todo_q <= '1;
    end else if (whole_walk && !maint_resume_i) begin
      todo_q <= '1;
    end else begin
      todo_q <= (todo_q & ~todo_clr) | todo_set;
    end
  end

  // ---------------------------------------------------------------- parity invalidation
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
                                      whole_walk |-> !wr_pending_i);
  // No refill line is written while a walk runs.
  a_no_write_in_walk : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                        line_wr_i |-> !walk_active_q);
  // A stopped walk leaves a set to resume in todo_q.
  a_stop_leaves_todo : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                        stopped_q |-> |todo_q);
  // A resumed request with nothing left in todo_q is done in the next cycle, without a walk.
  a_resume_empty_done : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                         whole_walk && resume_empty |=> maint_done_q &&
                                                                        !walk_active_q);
  // The bit of a set walked by a whole-cache walk is clear after it.
  a_walked_set_clear : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                        walk_active_q && walk_todo_q |=>
                                          !todo_q[$past(walk_set_q)]);
  // A whole-cache walk visits only sets of todo_q.
  a_walk_in_todo : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                    walk_active_q && walk_todo_q |-> todo_q[walk_set_q]);
  // verilog_format: on
`endif

endmodule
