// ib_fault_queue: event queue of the fault collector, between the event inputs and the log.
//
// Each input has one holding register, written with the event and the low bits of its arrival
// time. Two round-robin arbiters, one over the even and one over the odd inputs,
// move up to two held events a cycle into a FIFO of Depth entries, which gives one event a
// cycle to the log with its full arrival time. An uncorrected or fatal event that finds its
// holding register full of a corrected event that does not move on replaces it (the corrected
// one is dropped); any other event that finds it full is dropped. Arrivals and drops are
// counted per class (doc/fault.rst, "Event queue and log").
// Latency: an event is in its holding register the cycle after it arrives and at the output
// one cycle after its grant at the earliest. An event waits at most Sources cycles in its
// holding register and Depth cycles in the FIFO, inside the cycles that its stamp resolves.
// Handshakes: none; out_valid_o is taken every cycle (the log never waits).
module ib_fault_queue #(
  parameter int unsigned  Sources = ib_fault_pkg::FaultSources,
  parameter int unsigned  Depth = 4,
  parameter type          event_t = ib_if_pkg::ib_err_event_t,
  localparam int unsigned Classes = ib_fault_pkg::Classes,
  localparam int unsigned CntW = $clog2(Sources + 1)
) (
  // ---------------------------------------------------------------- clock and reset
  input  logic                       clk_i,
  input  logic                       rst_ni,             // power-on reset
  // ---------------------------------------------------------------- events
  input  event_t                     event_i[Sources],   // one per source a cycle, zero: none
  input  logic   [31:0]              time_i,             // time of the current cycle
  // ---------------------------------------------------------------- to the log
  output logic                       out_valid_o,
  output event_t                     out_event_o,
  output logic   [31:0]              out_time_o,         // arrival time of out_event_o
  // ---------------------------------------------------------------- counts, registered
  output logic   [Classes-1:0][CntW-1:0] arrived_o,      // events that arrived last cycle
  output logic   [Classes-1:0][CntW-1:0] dropped_o       // events the queue dropped last cycle
);
  import ib_fault_pkg::*;

  localparam int unsigned Half = Sources / 2;
  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned FillW = $clog2(Depth + 1);
  // An event waits at most Sources cycles in its holding register (Sources / 2 grants of its
  // arbiter, at least one every second cycle) and Depth cycles in the FIFO: its stamp needs
  // to tell apart that many cycles and no more.
  localparam int unsigned StampW = $clog2(Sources + Depth + 2);

  if (Sources < 2 || (Sources % 2) != 0) begin : g_bad_sources
    $fatal(1, "ib_fault_queue: Sources must be even and at least 2, is %0d", Sources);
  end
  if (Depth < 2 || Depth > 32) begin : g_bad_depth
    $fatal(1, "ib_fault_queue: Depth must be 2 to 32, is %0d", Depth);
  end

  typedef struct packed {
    event_t              ev;
    logic [StampW-1:0]   stamp;
  } held_t;

  typedef logic [Sources-1:0] src_vec_t;
  typedef logic [PtrW-1:0] ptr_t;
  typedef logic [FillW-1:0] fill_t;

  function automatic ptr_t ptr_add(ptr_t ptr, logic [1:0] n);
    logic [PtrW:0] sum;
    sum = {1'b0, ptr} + (PtrW + 1)'(n);
    if (sum >= (PtrW + 1)'(Depth)) sum = sum - (PtrW + 1)'(Depth);
    return sum[PtrW-1:0];
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Arrival: class of each input and of each holding register
  // ---------------------------------------------------------------------------------------------
  src_vec_t     hold_valid_q;
  held_t        hold_q[Sources];
  fault_class_e in_cls[Sources];
  src_vec_t     in_valid;
  src_vec_t     in_high;       // uncorrected or fatal
  src_vec_t     hold_corr;     // the holding register holds a corrected event
  src_vec_t     granted;
  src_vec_t     in_take;
  src_vec_t     in_drop;
  src_vec_t     replaced;      // a held corrected event gives way to a new higher one

  always_comb begin
    for (int unsigned i = 0; i < Sources; i++) begin
      in_cls[i] = event_class(event_i[i].fatal, event_i[i].uncorrected, event_i[i].corrected);
      in_valid[i] = (in_cls[i] != CLASS_NONE);
      in_high[i] = (in_cls[i] == CLASS_UNCORRECTED) || (in_cls[i] == CLASS_FATAL);
      hold_corr[i] = hold_valid_q[i] && !hold_q[i].ev.uncorrected && !hold_q[i].ev.fatal;
      replaced[i] = in_valid[i] && in_high[i] && hold_corr[i] && !granted[i];
      in_take[i] = in_valid[i] && (!hold_valid_q[i] || granted[i] || replaced[i]);
      in_drop[i] = in_valid[i] && !in_take[i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= '0;
    end else begin
      hold_valid_q <= in_take | (hold_valid_q & ~granted);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < Sources; i++) begin
      if (in_take[i]) begin
        hold_q[i] <= '{ev: event_i[i], stamp: time_i[StampW-1:0]};
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Grants: one arbiter per half (even and odd inputs), as many grants as the FIFO has room
  // ---------------------------------------------------------------------------------------------
  fill_t           fill_q;
  logic            fifo_pop;
  fill_t           room;
  logic [Half-1:0] req_even;
  logic [Half-1:0] req_odd;
  logic [Half-1:0] gnt_even;
  logic [Half-1:0] gnt_odd;
  logic            any_even;
  logic            any_odd;
  logic            allow_even;
  logic            allow_odd;
  logic            prefer_odd_q;  // which half goes first when the FIFO has room for one only

  always_comb begin
    for (int unsigned k = 0; k < Half; k++) begin
      req_even[k] = hold_valid_q[2*k];
      req_odd[k] = hold_valid_q[2*k+1];
    end
  end

  assign any_even = (req_even != '0);
  assign any_odd = (req_odd != '0);
  assign fifo_pop = (fill_q != '0);
  // The FIFO pops every cycle it holds an entry, so it always has room for at least one.
  assign room = fill_t'(Depth) - fill_q + fill_t'(fifo_pop);
  assign allow_even = any_even && ((room >= fill_t'(2)) || !any_odd || !prefer_odd_q);
  assign allow_odd = any_odd && ((room >= fill_t'(2)) || !any_even || prefer_odd_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_odd_q <= 1'b0;
    end else if (any_even && any_odd && (room < fill_t'(2))) begin
      prefer_odd_q <= !prefer_odd_q;
    end
  end

  ib_arb_rr #(
    .N(Half)
  ) u_arb_even (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (req_even),
    .gnt_o    (gnt_even),
    .advance_i(allow_even)
  );

  ib_arb_rr #(
    .N(Half)
  ) u_arb_odd (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (req_odd),
    .gnt_o    (gnt_odd),
    .advance_i(allow_odd)
  );

  held_t sel_even;
  held_t sel_odd;

  always_comb begin
    sel_even = '0;
    sel_odd = '0;
    for (int unsigned k = 0; k < Half; k++) begin
      granted[2*k] = gnt_even[k] && allow_even;
      granted[2*k+1] = gnt_odd[k] && allow_odd;
      if (gnt_even[k]) sel_even = sel_even | hold_q[2*k];
      if (gnt_odd[k]) sel_odd = sel_odd | hold_q[2*k+1];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // FIFO: two writes, one read a cycle
  // ---------------------------------------------------------------------------------------------
  held_t mem_q[Depth];
  ptr_t  wr_ptr_q;
  ptr_t  rd_ptr_q;
  ptr_t  wr_ptr_odd;

  assign wr_ptr_odd = ptr_add(wr_ptr_q, {1'b0, allow_even});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      fill_q <= '0;
    end else begin
      wr_ptr_q <= ptr_add(wr_ptr_q, {1'b0, allow_even} + {1'b0, allow_odd});
      if (fifo_pop) rd_ptr_q <= ptr_add(rd_ptr_q, 2'd1);
      fill_q <= fill_q + fill_t'(allow_even) + fill_t'(allow_odd) - fill_t'(fifo_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < Depth; e++) begin
      if (allow_even && (wr_ptr_q == ptr_t'(e))) begin
        mem_q[e] <= sel_even;
      end else if (allow_odd && (wr_ptr_odd == ptr_t'(e))) begin
        mem_q[e] <= sel_odd;
      end
    end
  end

  // The full arrival time: the current time minus the cycles since the stamp (modulo 2^StampW,
  // exact because no event waits that long).
  held_t             head;
  logic [StampW-1:0] age;

  assign head = mem_q[rd_ptr_q];
  assign age = time_i[StampW-1:0] - head.stamp;
  assign out_valid_o = fifo_pop;
  assign out_event_o = head.ev;
  assign out_time_o = time_i - 32'(age);

  // ---------------------------------------------------------------------------------------------
  // Counts per class, registered
  // ---------------------------------------------------------------------------------------------
  logic [Classes-1:0][CntW-1:0] arrived_d;
  logic [Classes-1:0][CntW-1:0] dropped_d;

  always_comb begin
    arrived_d = '0;
    dropped_d = '0;
    for (int unsigned i = 0; i < Sources; i++) begin
      unique case (in_cls[i])
        CLASS_CORRECTED: begin
          arrived_d[ClsCorr] = arrived_d[ClsCorr] + CntW'(1);
          dropped_d[ClsCorr] = dropped_d[ClsCorr] + CntW'(in_drop[i]);
        end
        CLASS_UNCORRECTED: begin
          arrived_d[ClsUnc] = arrived_d[ClsUnc] + CntW'(1);
          dropped_d[ClsUnc] = dropped_d[ClsUnc] + CntW'(in_drop[i]);
        end
        CLASS_FATAL: begin
          arrived_d[ClsFatal] = arrived_d[ClsFatal] + CntW'(1);
          dropped_d[ClsFatal] = dropped_d[ClsFatal] + CntW'(in_drop[i]);
        end
        default: ;
      endcase
      dropped_d[ClsCorr] = dropped_d[ClsCorr] + CntW'(replaced[i]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrived_o <= '0;
      dropped_o <= '0;
    end else begin
      arrived_o <= arrived_d;
      dropped_o <= dropped_d;
    end
  end

`ifndef SYNTHESIS
  // verilog_format: off  (keeps the assertions laid out by hand)
  a_gnt_even_onehot : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                       $onehot0(gnt_even));
  a_gnt_odd_onehot : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                      $onehot0(gnt_odd));
  a_fill_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                  fill_q <= fill_t'(Depth));
  // Every cycle with a held event moves at least one of them on.
  a_progress : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                (hold_valid_q != '0) |-> (allow_even || allow_odd));
  // A dropped uncorrected or fatal event found a held uncorrected or fatal one that stays.
  a_high_drop : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                 (in_drop & in_high) == (in_drop & in_high & ~hold_corr));
  // verilog_format: on
`endif

endmodule
