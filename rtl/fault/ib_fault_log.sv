// ib_fault_log: error log, first-event record and counters of the fault collector.
//
// The log holds Entries entries, oldest at index 0, in a shift register. Corrected entries
// may fill Entries - Entries / 2 of them; the rest is kept for uncorrected and fatal events.
// A corrected event is stored while there is room for it, else dropped. An uncorrected or
// fatal event is stored while the log is not full; at a full log it evicts the oldest
// corrected entry, and is dropped only when every entry is uncorrected or fatal. The first
// uncorrected or fatal event to reach the log since the power-on reset is kept in a record
// that nothing overwrites. Counters: events arrived per class (from the event queue's counts),
// events dropped or evicted per class, log overflows and queue drops (doc/fault.rst).
// Latency: an event given in a cycle is in the log, the record and LOG_COUNT at the next edge;
// fault_o is a register of the log's next state. Handshakes: none; pop_i, clear_i and the
// counter clears are one-cycle commands (clear wins over a pop; an event of that cycle is kept).
module ib_fault_log #(
  parameter int unsigned  Entries = 8,
  parameter int unsigned  Sources = ib_fault_pkg::FaultSources,
  parameter type          event_t = ib_if_pkg::ib_err_event_t,
  parameter type          entry_t = ib_fault_pkg::log_entry_t,
  localparam int unsigned Classes = ib_fault_pkg::Classes,
  localparam int unsigned CountW = $clog2(Entries + 1),
  localparam int unsigned SrcCntW = $clog2(Sources + 1)
) (
  // ---------------------------------------------------------------- clock and reset
  input  logic                              clk_i,
  input  logic                              rst_ni,          // power-on reset
  // ---------------------------------------------------------------- from the event queue
  input  logic                              in_valid_i,
  input  event_t                            in_event_i,
  input  logic [31:0]                       in_time_i,       // arrival time
  input  logic [Classes-1:0][SrcCntW-1:0]   arrived_i,       // arrivals per class
  input  logic [Classes-1:0][SrcCntW-1:0]   queue_dropped_i, // queue drops per class
  // ---------------------------------------------------------------- commands
  input  logic                              pop_i,           // remove the oldest entry
  input  logic                              clear_i,         // empty the log
  input  logic                              cnt_corr_clear_i,
  input  logic                              cnt_unc_clear_i,
  input  logic                              cnt_fatal_clear_i,
  input  logic                              cnt_ovf_clear_i,
  input  logic                              drop_clear_i,
  // ---------------------------------------------------------------- status
  output entry_t                            head_o,          // oldest entry, zero when empty
  output logic [CountW-1:0]                 count_o,         // entries held
  output logic                              fault_o,         // the log holds an entry
  output logic                              first_valid_o,
  output entry_t                            first_o,         // with first_valid_o
  output logic [31:0]                       cnt_corr_o,
  output logic [31:0]                       cnt_unc_o,
  output logic [31:0]                       cnt_fatal_o,
  output logic [15:0]                       cnt_log_ovf_o,
  output logic [15:0]                       cnt_drop_o,      // queue drops, all classes
  output logic [15:0]                       drop_corr_o,
  output logic [7:0]                        drop_unc_o,
  output logic [7:0]                        drop_fatal_o
);
  import ib_if_pkg::*;
  import ib_fault_pkg::*;

  localparam int unsigned IdxW = (Entries > 1) ? $clog2(Entries) : 1;
  localparam int unsigned CorrMax = Entries - Entries / 2;
  typedef logic [CountW-1:0] count_t;
  typedef logic [IdxW-1:0] idx_t;

  if (Entries < 1 || Entries > 32) begin : g_bad_entries
    $fatal(1, "ib_fault_log: ib_cfg_t.FaultLogEntries must be 1 to 32, is %0d", Entries);
  end

  // ---------------------------------------------------------------------------------------------
  // New entry
  // ---------------------------------------------------------------------------------------------
  fault_class_e in_cls;
  entry_t       new_entry;
  logic         in_high;

  assign in_cls = event_class(in_event_i.fatal, in_event_i.uncorrected, in_event_i.corrected);
  assign in_high = in_valid_i && ((in_cls == CLASS_UNCORRECTED) || (in_cls == CLASS_FATAL));

  always_comb begin
    new_entry = '0;
    new_entry.cls = in_cls;
    new_entry.src = in_event_i.src;
    new_entry.addr = in_event_i.addr;
    new_entry.syndrome = in_event_i.syndrome;
    new_entry.way = in_event_i.way;
    new_entry.id = in_event_i.id;
    new_entry.be = in_event_i.be;
    new_entry.master = in_event_i.master;
    new_entry.time_stamp = in_time_i;
  end

  // ---------------------------------------------------------------------------------------------
  // Store, evict or drop
  // ---------------------------------------------------------------------------------------------
  entry_t              log_q[Entries];
  count_t              count_q;
  logic [Entries-1:0]  is_corr;       // valid corrected entries
  count_t              corr_count;
  logic                has_corr;
  idx_t                oldest_corr;
  logic                full;
  logic                do_pop;
  logic                room;
  logic                corr_room;
  logic                do_store;
  logic                do_evict;
  logic                do_drop;
  logic                do_remove;
  idx_t                remove_idx;
  count_t              write_pos;
  count_t              count_d;

  always_comb begin
    corr_count = '0;
    has_corr = 1'b0;
    oldest_corr = '0;
    for (int i = Entries - 1; i >= 0; i--) begin
      is_corr[i] = (count_t'(i) < count_q) && (log_q[i].cls == CLASS_CORRECTED);
      corr_count = corr_count + count_t'(is_corr[i]);
      if (is_corr[i]) begin
        has_corr = 1'b1;
        oldest_corr = idx_t'(i);
      end
    end
  end

  assign full = (count_q == count_t'(Entries));
  assign do_pop = pop_i && (count_q != '0) && !clear_i;
  assign room = !full || do_pop;
  // A pop of a corrected entry frees its share in the same cycle.
  assign corr_room = (corr_count - count_t'(do_pop && is_corr[0])) < count_t'(CorrMax);
  // A clear empties the log; an event of the same cycle becomes its first entry.
  assign do_evict = in_high && !room && has_corr && !clear_i;
  assign do_store = in_valid_i &&
                    (clear_i || (in_high ? (room || has_corr) : (room && corr_room)));
  assign do_drop = in_valid_i && !do_store;
  assign do_remove = do_pop || do_evict;
  assign remove_idx = do_pop ? '0 : oldest_corr;
  assign write_pos = clear_i ? '0 : count_q - count_t'(do_remove);
  assign count_d = clear_i ? count_t'(do_store) :
                   count_q - count_t'(do_remove) + count_t'(do_store);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      fault_o <= 1'b0;
    end else begin
      count_q <= count_d;
      fault_o <= (count_d != '0);
    end
  end

  // Entries above the removed one move down by one; the new entry goes to the first free one.
  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < Entries; i++) begin
      if (do_store && (write_pos == count_t'(i))) begin
        log_q[i] <= new_entry;
      end else if (do_remove && (idx_t'(i) >= remove_idx) && (i + 1 < Entries)) begin
        log_q[i] <= log_q[(i+1)%Entries];
      end
    end
  end

  assign head_o = (count_q != '0) ? log_q[0] : '0;
  assign count_o = count_q;

  // ---------------------------------------------------------------------------------------------
  // First uncorrected or fatal event since the power-on reset
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_valid_o <= 1'b0;
    end else if (in_high) begin
      first_valid_o <= 1'b1;
    end
  end

  // Datapath: read only while first_valid_o is set.
  always_ff @(posedge clk_i) begin
    if (in_high && !first_valid_o) begin
      first_o <= new_entry;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Counters, saturating; a clear wins over an increment of the same cycle
  // ---------------------------------------------------------------------------------------------
  function automatic logic [31:0] sat_add32(logic [31:0] a, logic [SrcCntW-1:0] b);
    logic [32:0] sum;
    sum = {1'b0, a} + 33'(b);
    return sum[32] ? '1 : sum[31:0];
  endfunction

  function automatic logic [15:0] sat_add16(logic [15:0] a, logic [SrcCntW:0] b);
    logic [16:0] sum;
    sum = {1'b0, a} + 17'(b);
    return sum[16] ? '1 : sum[15:0];
  endfunction

  function automatic logic [7:0] sat_add8(logic [7:0] a, logic [SrcCntW:0] b);
    logic [8:0] sum;
    sum = {1'b0, a} + 9'(b);
    return sum[8] ? '1 : sum[7:0];
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_corr_o <= '0;
      cnt_unc_o <= '0;
      cnt_fatal_o <= '0;
    end else begin
      cnt_corr_o <= cnt_corr_clear_i ? '0 : sat_add32(cnt_corr_o, arrived_i[ClsCorr]);
      cnt_unc_o <= cnt_unc_clear_i ? '0 : sat_add32(cnt_unc_o, arrived_i[ClsUnc]);
      cnt_fatal_o <= cnt_fatal_clear_i ? '0 : sat_add32(cnt_fatal_o, arrived_i[ClsFatal]);
    end
  end

  // Losses at the log this cycle, per class: the dropped new event and the evicted entry.
  logic [Classes-1:0] log_lost;
  logic [SrcCntW:0]   queue_lost;

  always_comb begin
    log_lost = '0;
    if (do_drop) begin
      unique case (in_cls)
        CLASS_CORRECTED: log_lost[ClsCorr] = 1'b1;
        CLASS_UNCORRECTED: log_lost[ClsUnc] = 1'b1;
        CLASS_FATAL: log_lost[ClsFatal] = 1'b1;
        default: ;
      endcase
    end
    if (do_evict) log_lost[ClsCorr] = 1'b1;
    queue_lost = (SrcCntW + 1)'(queue_dropped_i[ClsCorr]) +
                 (SrcCntW + 1)'(queue_dropped_i[ClsUnc]) +
                 (SrcCntW + 1)'(queue_dropped_i[ClsFatal]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_log_ovf_o <= '0;
      cnt_drop_o <= '0;
    end else if (cnt_ovf_clear_i) begin
      cnt_log_ovf_o <= '0;
      cnt_drop_o <= '0;
    end else begin
      cnt_log_ovf_o <= sat_add16(cnt_log_ovf_o, (SrcCntW + 1)'(do_drop || do_evict));
      cnt_drop_o <= sat_add16(cnt_drop_o, queue_lost);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_corr_o <= '0;
      drop_unc_o <= '0;
      drop_fatal_o <= '0;
    end else if (drop_clear_i) begin
      drop_corr_o <= '0;
      drop_unc_o <= '0;
      drop_fatal_o <= '0;
    end else begin
      drop_corr_o <= sat_add16(drop_corr_o, (SrcCntW + 1)'(queue_dropped_i[ClsCorr]) +
                                            (SrcCntW + 1)'(log_lost[ClsCorr]));
      drop_unc_o <= sat_add8(drop_unc_o, (SrcCntW + 1)'(queue_dropped_i[ClsUnc]) +
                                         (SrcCntW + 1)'(log_lost[ClsUnc]));
      drop_fatal_o <= sat_add8(drop_fatal_o, (SrcCntW + 1)'(queue_dropped_i[ClsFatal]) +
                                             (SrcCntW + 1)'(log_lost[ClsFatal]));
    end
  end

`ifndef SYNTHESIS
  // verilog_format: off  (keeps the assertions laid out by hand)
  a_count_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                   count_q <= count_t'(Entries));
  // Corrected entries never take the room kept for uncorrected and fatal events.
  a_corr_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                  corr_count <= count_t'(CorrMax));
  // An uncorrected or fatal event is dropped only when every entry is uncorrected or fatal.
  a_high_kept : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                 in_high && do_drop |-> full && !has_corr && !do_pop);
  // The record is never overwritten.
  a_first_kept : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                  first_valid_o |=> first_valid_o && $stable(first_o));
  // verilog_format: on
`endif

endmodule
