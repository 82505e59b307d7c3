// ib_fault_log: event queue, severity counters and error log of the fault collector.
//
// Each of the Sources inputs has one holding register; a round-robin arbiter moves one held
// event a cycle, through a pipeline register, into the log, a FIFO of Entries entries, with
// the timestamp of the cycle it left its holding register. An
// event that finds its holding register full is dropped and counted; an event that finds the
// log full is counted as log overflow. Class counters count every event that leaves the
// queue (doc/fault.rst, "Event queue and log").
// Latency: an event is in its holding register the cycle after it arrives and in the log two
// to Sources + 1 cycles later. Handshakes: none; pop_i and clear_i are one-cycle commands (clear
// wins over pop and over the write of the same cycle).
module ib_fault_log #(
  parameter int unsigned  Entries = 8,
  parameter int unsigned  Sources = ib_fault_pkg::FaultSources,
  parameter type          event_t = ib_if_pkg::ib_err_event_t,
  parameter type          entry_t = ib_fault_pkg::log_entry_t,
  localparam int unsigned CountW = $clog2(Entries + 1)
) (
  // ---------------------------------------------------------------- clock and reset
  input  logic              clk_i,
  input  logic              rst_ni,
  // ---------------------------------------------------------------- events
  input  event_t            event_i[Sources],  // one per source a cycle, zero when none
  input  logic [31:0]       time_i,            // timestamp of the current cycle
  // ---------------------------------------------------------------- commands
  input  logic              pop_i,             // remove the oldest entry
  input  logic              clear_i,           // empty the log
  input  logic              cnt_corr_clear_i,
  input  logic              cnt_unc_clear_i,
  input  logic              cnt_fatal_clear_i,
  input  logic              cnt_ovf_clear_i,
  // ---------------------------------------------------------------- status
  output entry_t            head_o,            // oldest entry, zero when empty
  output logic [CountW-1:0] count_o,           // entries held
  output logic [31:0]       cnt_corr_o,
  output logic [31:0]       cnt_unc_o,
  output logic [31:0]       cnt_fatal_o,
  output logic [15:0]       cnt_log_ovf_o,
  output logic [15:0]       cnt_drop_o
);
  import ib_if_pkg::*;
  import ib_fault_pkg::*;

  localparam int unsigned PtrW = (Entries > 1) ? $clog2(Entries) : 1;
  localparam int unsigned DropW = $clog2(Sources + 1);
  typedef logic [PtrW-1:0] ptr_t;
  typedef logic [CountW-1:0] count_t;
  typedef logic [Sources-1:0] src_vec_t;

  if (Entries < 1) begin : g_bad_entries
    $fatal(1, "ib_fault_log: ib_cfg_t.FaultLogEntries must be at least 1, is %0d", Entries);
  end

  function automatic ptr_t ptr_next(ptr_t ptr);
    return (ptr == ptr_t'(Entries - 1)) ? '0 : ptr + ptr_t'(1);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Holding registers and arbiter
  // ---------------------------------------------------------------------------------------------
  src_vec_t hold_valid_q;
  event_t   hold_q[Sources];
  src_vec_t in_valid;
  src_vec_t in_take;
  src_vec_t in_drop;
  src_vec_t gnt;
  logic     sel_valid;
  event_t   sel_event;

  ib_arb_rr #(
    .N(Sources)
  ) u_arb (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (hold_valid_q),
    .gnt_o    (gnt),
    .advance_i(sel_valid)
  );

  always_comb begin
    for (int unsigned i = 0; i < Sources; i++) begin
      in_valid[i] = event_i[i].corrected || event_i[i].uncorrected || event_i[i].fatal;
      in_take[i] = in_valid[i] && (!hold_valid_q[i] || gnt[i]);
      in_drop[i] = in_valid[i] && !in_take[i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= '0;
    end else begin
      hold_valid_q <= in_take | (hold_valid_q & ~gnt);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < Sources; i++) begin
      if (in_take[i]) begin
        hold_q[i] <= event_i[i];
      end
    end
  end

  assign sel_valid = (hold_valid_q != '0);

  // Pipeline register between the arbiter and the log: the selected event and its timestamp.
  logic   pipe_valid_q;
  event_t pipe_event_q;
  logic [31:0] pipe_time_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_valid_q <= 1'b0;
    end else begin
      pipe_valid_q <= sel_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sel_valid) begin
      pipe_event_q <= sel_event;
      pipe_time_q <= time_i;
    end
  end

  always_comb begin
    sel_event = '0;
    for (int unsigned i = 0; i < Sources; i++) begin
      if (gnt[i]) sel_event = sel_event | hold_q[i];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Log FIFO
  // ---------------------------------------------------------------------------------------------
  fault_class_e pipe_class;

  assign pipe_class = event_class(
    pipe_event_q.fatal, pipe_event_q.uncorrected, pipe_event_q.corrected
  );

  entry_t mem_q[Entries];
  ptr_t   wr_ptr_q;
  ptr_t   rd_ptr_q;
  count_t count_q;
  logic   full;
  logic   empty;
  logic   do_pop;
  logic   do_write;
  logic   overflow;
  entry_t new_entry;

  assign full = (count_q == count_t'(Entries));
  assign empty = (count_q == '0);
  assign do_pop = pop_i && !empty && !clear_i;
  assign do_write = pipe_valid_q && (!full || do_pop) && !clear_i;
  assign overflow = pipe_valid_q && full && !do_pop && !clear_i;

  always_comb begin
    new_entry = '0;
    new_entry.cls = pipe_class;
    new_entry.src = pipe_event_q.src;
    new_entry.addr = pipe_event_q.addr;
    new_entry.syndrome = pipe_event_q.syndrome;
    new_entry.way = pipe_event_q.way;
    new_entry.id = pipe_event_q.id;
    new_entry.be = pipe_event_q.be;
    new_entry.master = pipe_event_q.master;
    new_entry.time_stamp = pipe_time_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q <= '0;
    end else if (clear_i) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q <= '0;
    end else begin
      if (do_write) wr_ptr_q <= ptr_next(wr_ptr_q);
      if (do_pop) rd_ptr_q <= ptr_next(rd_ptr_q);
      count_q <= count_q + count_t'(do_write) - count_t'(do_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (do_write) begin
      mem_q[wr_ptr_q] <= new_entry;
    end
  end

  assign head_o = empty ? '0 : mem_q[rd_ptr_q];
  assign count_o = count_q;

  // ---------------------------------------------------------------------------------------------
  // Counters (saturating; a clear wins over an increment of the same cycle)
  // ---------------------------------------------------------------------------------------------
  logic [DropW-1:0] drops;

  always_comb begin
    drops = '0;
    for (int unsigned i = 0; i < Sources; i++) begin
      drops = drops + DropW'(in_drop[i]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_corr_o <= '0;
      cnt_unc_o <= '0;
      cnt_fatal_o <= '0;
    end else begin
      if (cnt_corr_clear_i) begin
        cnt_corr_o <= '0;
      end else if (pipe_valid_q && (pipe_class == CLASS_CORRECTED) && (cnt_corr_o != '1)) begin
        cnt_corr_o <= cnt_corr_o + 32'd1;
      end
      if (cnt_unc_clear_i) begin
        cnt_unc_o <= '0;
      end else if (pipe_valid_q && (pipe_class == CLASS_UNCORRECTED) && (cnt_unc_o != '1)) begin
        cnt_unc_o <= cnt_unc_o + 32'd1;
      end
      if (cnt_fatal_clear_i) begin
        cnt_fatal_o <= '0;
      end else if (pipe_valid_q && (pipe_class == CLASS_FATAL) && (cnt_fatal_o != '1)) begin
        cnt_fatal_o <= cnt_fatal_o + 32'd1;
      end
    end
  end

  logic [16:0] drop_sum;

  assign drop_sum = {1'b0, cnt_drop_o} + 17'(drops);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_log_ovf_o <= '0;
      cnt_drop_o <= '0;
    end else if (cnt_ovf_clear_i) begin
      cnt_log_ovf_o <= '0;
      cnt_drop_o <= '0;
    end else begin
      if (overflow && (cnt_log_ovf_o != '1)) begin
        cnt_log_ovf_o <= cnt_log_ovf_o + 16'd1;
      end
      cnt_drop_o <= drop_sum[16] ? '1 : drop_sum[15:0];
    end
  end

`ifndef SYNTHESIS
  // verilog_format: off  (keeps the assertions laid out by hand)
  a_gnt_onehot : assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt));
  a_gnt_when_req : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                    (hold_valid_q != '0) |-> (gnt != '0));
  a_count_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                   count_q <= count_t'(Entries));
  // verilog_format: on
`endif

endmodule
