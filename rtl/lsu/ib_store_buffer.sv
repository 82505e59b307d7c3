// ib_store_buffer: in-order store buffer of the load-store unit, with load forwarding.
//
// Depth entries of one word each (word address, byte enables, lane-aligned data, target: ITCM,
// DTCM or the D-cache port, and the privilege of the store),
// kept in a circular queue: the oldest entries are committed, the youngest may not be yet.
// A store enters from the memory stage (enq_valid_i while enq_ready_o, which is registered
// "not full"); commit_i marks the oldest uncommitted entry committed when its store retires;
// flush_i drops every uncommitted entry (a commit in the same cycle is applied first).
// Committed entries drain in order: drain_valid_o with the head entry until drain_ready_i.
// Forwarding: lookup_en_i captures, in the cycle a load moves from execute to memory, which
// entries hold the load's word (lookup_word_i comes from the address adder and only reaches
// flops). In the memory stage fwd_be_i (the load's byte enables) selects the youngest of them
// that overlaps the load: fwd_full_o when it holds every byte the load reads, with its word on
// fwd_data_o; fwd_hit_o while any overlapping entry is still buffered (a load that is not
// fully covered waits until that is low, then reads memory again).
// Latency: an entry can drain in the cycle after it is committed. Handshakes: enq and drain
// are valid/ready; commit and flush are single-cycle pulses.
module ib_store_buffer #(
  parameter int unsigned  Depth = 4,
  localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1,
  localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
  // ---------------------------------------------------------------- clock and reset
  input  logic        clk_i,          // core clock
  input  logic        rst_ni,         // asynchronous reset, active low
  // ---------------------------------------------------------------- enqueue (memory stage)
  input  logic        enq_valid_i,    // a store enters
  output logic        enq_ready_o,    // an entry is free (registered)
  input  logic        enq_itcm_i,     // target: ITCM (else DTCM)
  input  logic        enq_dcache_i,   // target: the D-cache port (enq_itcm_i is then ignored)
  input  logic        enq_user_i,     // U-mode store
  input  logic [29:0] enq_word_i,     // word address
  input  logic [3:0]  enq_be_i,       // byte enables
  input  logic [31:0] enq_data_i,     // lane-aligned data
  // ---------------------------------------------------------------- writeback
  input  logic        commit_i,       // the store of the oldest uncommitted entry retired
  input  logic        flush_i,        // drop every uncommitted entry
  // ---------------------------------------------------------------- forwarding
  input  logic        lookup_en_i,    // a load moves from execute to memory
  input  logic [29:0] lookup_word_i,  // its word address (execute stage)
  input  logic [3:0]  fwd_be_i,       // byte enables of the load in the memory stage
  output logic        fwd_hit_o,      // an entry overlapping the load is buffered
  output logic        fwd_full_o,     // the youngest overlapping entry covers the load
  output logic [31:0] fwd_data_o,     // that entry's lane-aligned data
  // ---------------------------------------------------------------- drain towards the TCMs
  output logic        drain_valid_o,  // the head entry is committed
  output logic        drain_itcm_o,   // its target: ITCM (else DTCM)
  output logic        drain_dcache_o, // its target: the D-cache port
  output logic        drain_user_o,   // U-mode store
  output logic [29:0] drain_word_o,
  output logic [3:0]  drain_be_o,
  output logic [31:0] drain_data_o,
  input  logic        drain_ready_i,  // the TCM port granted the head entry
  // ---------------------------------------------------------------- status (registered)
  output logic        empty_o,        // no entry, committed or not
  output logic        full_o          // no free entry
);
  if (Depth < 1 || Depth > 8) begin : g_bad_depth
    $fatal(1, "ib_store_buffer: Depth must be 1..8, is %0d", Depth);
  end

  typedef logic [PtrWidth-1:0] ptr_t;
  typedef logic [CountWidth-1:0] count_t;

  function automatic ptr_t ptr_inc(ptr_t ptr);
    return (ptr == ptr_t'(Depth - 1)) ? '0 : ptr + ptr_t'(1);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // State: control (reset) and entry data (enabled on enqueue, no reset)
  // ---------------------------------------------------------------------------------------------
  logic [Depth-1:0] valid_q;        // entry holds a store
  logic [Depth-1:0] valid_d;
  logic [Depth-1:0] committed_q;    // entry's store retired
  logic [Depth-1:0] committed_d;
  logic [Depth-1:0] match_q;        // entry holds the word of the load in the memory stage
  logic [Depth-1:0] match_d;
  ptr_t             head_q;         // oldest entry
  ptr_t             head_d;
  ptr_t             tail_q;         // next free entry
  ptr_t             tail_d;
  ptr_t             commit_ptr_q;   // oldest uncommitted entry
  ptr_t             commit_ptr_d;
  count_t           count_q;        // entries
  count_t           count_d;
  count_t           committed_count_q;
  count_t           committed_count_d;

  logic             itcm_q[Depth];
  logic             dcache_q[Depth];
  logic             user_q[Depth];
  logic [29:0]      word_q[Depth];
  logic [3:0]       be_q[Depth];
  logic [31:0]      data_q[Depth];

  logic             enq_fire;
  logic             commit_fire;
  logic             drain_fire;

  assign enq_ready_o = (count_q != count_t'(Depth));
  assign enq_fire = enq_valid_i && enq_ready_o && !flush_i;
  assign commit_fire = commit_i && (count_q != committed_count_q);
  assign drain_valid_o = (committed_count_q != '0);
  assign drain_fire = drain_valid_o && drain_ready_i;
  assign empty_o = (count_q == '0);
  assign full_o = !enq_ready_o;

  // ---------------------------------------------------------------------------------------------
  // Pointers and counts. Uncommitted entries are the youngest ones, from commit_ptr to tail, so
  // a flush moves the tail back to the commit pointer.
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    head_d = drain_fire ? ptr_inc(head_q) : head_q;
    commit_ptr_d = commit_fire ? ptr_inc(commit_ptr_q) : commit_ptr_q;
    committed_count_d = committed_count_q + count_t'(commit_fire) - count_t'(drain_fire);
    if (flush_i) begin
      tail_d = commit_ptr_d;
      count_d = committed_count_d;
    end else begin
      tail_d = enq_fire ? ptr_inc(tail_q) : tail_q;
      count_d = count_q + count_t'(enq_fire) - count_t'(drain_fire);
    end
  end

  always_comb begin
    valid_d = valid_q;
    committed_d = committed_q;
    if (commit_fire) begin
      committed_d[commit_ptr_q] = 1'b1;
    end
    if (drain_fire) begin
      valid_d[head_q] = 1'b0;
      committed_d[head_q] = 1'b0;
    end
    if (flush_i) begin
      valid_d = valid_d & committed_d;
    end else if (enq_fire) begin
      valid_d[tail_q] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      committed_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      commit_ptr_q <= '0;
      count_q <= '0;
      committed_count_q <= '0;
    end else begin
      valid_q <= valid_d;
      committed_q <= committed_d;
      head_q <= head_d;
      tail_q <= tail_d;
      commit_ptr_q <= commit_ptr_d;
      count_q <= count_d;
      committed_count_q <= committed_count_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (enq_fire) begin
      itcm_q[tail_q] <= enq_itcm_i;
      dcache_q[tail_q] <= enq_dcache_i;
      user_q[tail_q] <= enq_user_i;
      word_q[tail_q] <= enq_word_i;
      be_q[tail_q] <= enq_be_i;
      data_q[tail_q] <= enq_data_i;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Drain: the head entry
  // ---------------------------------------------------------------------------------------------
  assign drain_itcm_o = itcm_q[head_q];
  assign drain_dcache_o = dcache_q[head_q];
  assign drain_user_o = user_q[head_q];
  assign drain_word_o = word_q[head_q];
  assign drain_be_o = be_q[head_q];
  assign drain_data_o = data_q[head_q];

  // ---------------------------------------------------------------------------------------------
  // Forwarding. The word compare runs in execute against the address adder and lands in
  // match_q; the entry entering in that same cycle (an older store leaving the memory stage)
  // is compared with its own address. While the load waits in the memory stage no store can
  // enter, so match_q stays exact; entries that drain drop out through valid_q.
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    match_d = match_q;
    if (lookup_en_i) begin
      for (int unsigned i = 0; i < Depth; i++) begin
        if (enq_fire && (tail_q == ptr_t'(i))) begin
          match_d[i] = (enq_word_i == lookup_word_i);
        end else begin
          match_d[i] = valid_q[i] && (word_q[i] == lookup_word_i);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      match_q <= '0;
    end else begin
      match_q <= match_d;
    end
  end

  // Age of each entry: 0 for the head (oldest). The youngest overlapping entry wins.
  ptr_t             age[Depth];
  logic [Depth-1:0] overlap;
  logic [Depth-1:0] youngest;

  always_comb begin
    for (int unsigned i = 0; i < Depth; i++) begin
      if (ptr_t'(i) >= head_q) begin
        age[i] = ptr_t'(i) - head_q;
      end else begin
        age[i] = ptr_t'(i + Depth) - head_q;
      end
      overlap[i] = match_q[i] && valid_q[i] && ((be_q[i] & fwd_be_i) != 4'b0000);
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < Depth; i++) begin
      youngest[i] = overlap[i];
      for (int unsigned j = 0; j < Depth; j++) begin
        if (overlap[j] && (age[j] > age[i])) begin
          youngest[i] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    fwd_data_o = '0;
    fwd_full_o = 1'b0;
    for (int unsigned i = 0; i < Depth; i++) begin
      if (youngest[i]) begin
        fwd_data_o = fwd_data_o | data_q[i];
        fwd_full_o = fwd_full_o | ((be_q[i] & fwd_be_i) == fwd_be_i);
      end
    end
  end

  assign fwd_hit_o = (overlap != '0);

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  // Occupancy bounds: committed entries are a part of all entries, at most Depth.
  a_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (count_q <= count_t'(Depth)) && (committed_count_q <= count_q));
  a_count_matches_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(valid_q) == int'(count_q));
  a_committed_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
    committed_q
  ) == int'(committed_count_q));
  // No commit without an uncommitted entry.
  a_commit_has_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    commit_i |-> (count_q != committed_count_q));
  // The drained entry is the oldest and committed.
  a_drain_head_committed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    drain_valid_o |-> valid_q[head_q] && committed_q[head_q]);
  // Exactly one youngest overlapping entry when any overlaps.
  a_youngest_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
    youngest
  ) && ((overlap != '0) == (youngest != '0)));

  // In-order drain: every entry carries a sequence number given at enqueue (rewound past the
  // flushed entries); entries drain with consecutive numbers.
  logic [31:0] seq_q[Depth];
  logic [31:0] enq_seq_q;
  logic [31:0] commit_seq_q;
  logic [31:0] drain_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enq_seq_q <= '0;
      commit_seq_q <= '0;
      drain_seq_q <= '0;
    end else begin
      if (commit_fire) begin
        commit_seq_q <= commit_seq_q + 1;
      end
      if (flush_i) begin
        enq_seq_q <= commit_seq_q + 32'(commit_fire);
      end else if (enq_fire) begin
        enq_seq_q <= enq_seq_q + 1;
      end
      if (drain_fire) begin
        drain_seq_q <= drain_seq_q + 1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (enq_fire) begin
      seq_q[tail_q] <= enq_seq_q;
    end
  end

  a_in_order_drain :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    drain_fire |-> seq_q[head_q] == drain_seq_q);
`endif

endmodule
