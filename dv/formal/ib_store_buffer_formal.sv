// ib_store_buffer_formal: proof harness of ib_store_buffer (SymbiYosys,
// dv/formal/ib_store_buffer.sby): the drain order.
//
// Free inputs drive an ib_store_buffer of Depth entries as ib_lsu instantiates it (ftl: 4,
// channel: 2). Each store carries free target, privilege, byte enables and a few free bits of
// word address and data (the order does not depend on the other bits, which are zero here).
// A reference queue written from the rules (a shift register in program order with a count of
// entries and of committed ones: a drain takes the oldest, a commit marks the oldest
// uncommitted, a flush drops the uncommitted ones after the commit of its cycle, a store
// enters when an entry is free and no flush is on) predicts the outputs. Proved: the drained
// entry is always the oldest committed store, with all its fields, so stores leave in the
// order they were committed and none is lost, duplicated or drained uncommitted; drain_valid,
// enq_ready and empty follow the reference. commit_i is given only while the reference holds
// an uncommitted store (the load-store unit commits a buffered store only). The covers reach
// a full buffer, a drain after a wrap of the pointers, a drain after a flush and (Depth > 2) a
// drain, a commit and an enqueue in one cycle. Each property
// is one clocked expression, as the proof front end requires; the same properties follow as
// concurrent SVA.
module ib_store_buffer_formal #(
  parameter int unsigned Depth = 4
) (
  input logic       clk_i,
  input logic       rst_ni,
  input logic       enq_valid_i,
  input logic       enq_itcm_i,
  input logic       enq_dcache_i,
  input logic       enq_user_i,
  input logic [2:0] enq_word_i,     // low word-address bits (the others zero)
  input logic [3:0] enq_be_i,
  input logic [3:0] enq_data_i,     // low data bits (the others zero)
  input logic       commit_req_i,   // commit, when an uncommitted store is buffered
  input logic       flush_i,
  input logic       drain_ready_i,
  input logic       lookup_en_i,
  input logic [2:0] lookup_word_i,
  input logic [3:0] fwd_be_i
);
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned WrapWidth = $clog2(2 * Depth + 2);

  typedef logic [CountWidth-1:0] count_t;
  typedef logic [WrapWidth-1:0] drained_t;
  typedef struct packed {
    logic       itcm;
    logic       dcache;
    logic       user;
    logic [2:0] word;
    logic [3:0] be;
    logic [3:0] data;
  } entry_t;

  // verilog_format: off  (keeps the properties laid out by hand)
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  a_start_in_reset : assume property (@(posedge clk_i) !init_q || !rst_ni);
  // verilog_format: on

  // ---------------------------------------------------------------- reference queue
  entry_t ref_q[Depth];        // index 0: the oldest store
  count_t ref_count_q;         // stores buffered
  count_t ref_committed_q;     // of them committed (the oldest ones)
  entry_t enq_entry;
  logic   commit;
  logic   ref_enq_fire;
  logic   ref_drain_fire;
  count_t count_after_drain;
  count_t committed_after;

  assign enq_entry = '{
    itcm: enq_itcm_i,
    dcache: enq_dcache_i,
    user: enq_user_i,
    word: enq_word_i,
    be: enq_be_i,
    data: enq_data_i
  };
  assign commit = commit_req_i && (ref_count_q != ref_committed_q);
  assign ref_enq_fire = enq_valid_i && (ref_count_q != count_t'(Depth)) && !flush_i;

  logic        drain_valid;
  logic        drain_itcm;
  logic        drain_dcache;
  logic        drain_user;
  logic [29:0] drain_word;
  logic [3:0]  drain_be;
  logic [31:0] drain_data;
  logic        enq_ready;
  logic        empty;
  logic        full;
  // Forwarding is outside this proof (the load-store unit's tests check it).
  /* verilator lint_off UNUSEDSIGNAL */
  logic        fwd_hit;
  logic        fwd_full;
  logic [31:0] fwd_data;
  /* verilator lint_on UNUSEDSIGNAL */

  assign ref_drain_fire = drain_valid && drain_ready_i;
  assign count_after_drain = ref_count_q - count_t'(ref_drain_fire);
  assign committed_after = ref_committed_q + count_t'(commit) - count_t'(ref_drain_fire);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_count_q <= '0;
      ref_committed_q <= '0;
    end else begin
      ref_committed_q <= committed_after;
      if (flush_i) begin
        ref_count_q <= committed_after;
      end else begin
        ref_count_q <= count_after_drain + count_t'(ref_enq_fire);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < Depth; i++) begin
      if (ref_enq_fire && count_t'(i) == count_after_drain) begin
        ref_q[i] <= enq_entry;
      end else if (ref_drain_fire) begin
        ref_q[i] <= (i + 1 < Depth) ? ref_q[i+1] : ref_q[i];
      end
    end
  end

  // ---------------------------------------------------------------- device under proof
  ib_store_buffer #(
    .Depth(Depth)
  ) u_dut (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .enq_valid_i   (enq_valid_i),
    .enq_ready_o   (enq_ready),
    .enq_itcm_i    (enq_itcm_i),
    .enq_dcache_i  (enq_dcache_i),
    .enq_user_i    (enq_user_i),
    .enq_word_i    ({27'd0, enq_word_i}),
    .enq_be_i      (enq_be_i),
    .enq_data_i    ({28'd0, enq_data_i}),
    .commit_i      (commit),
    .flush_i       (flush_i),
    .lookup_en_i   (lookup_en_i),
    .lookup_word_i ({27'd0, lookup_word_i}),
    .fwd_be_i      (fwd_be_i),
    .fwd_hit_o     (fwd_hit),
    .fwd_full_o    (fwd_full),
    .fwd_data_o    (fwd_data),
    .drain_valid_o (drain_valid),
    .drain_itcm_o  (drain_itcm),
    .drain_dcache_o(drain_dcache),
    .drain_user_o  (drain_user),
    .drain_word_o  (drain_word),
    .drain_be_o    (drain_be),
    .drain_data_o  (drain_data),
    .drain_ready_i (drain_ready_i),
    .empty_o       (empty),
    .full_o        (full)
  );

  entry_t drain_entry;
  logic   drain_high_zero;     // the bits the harness keeps zero come out zero
  logic   drain_matches;

  assign drain_entry = '{
    itcm: drain_itcm,
    dcache: drain_dcache,
    user: drain_user,
    word: drain_word[2:0],
    be: drain_be,
    data: drain_data[3:0]
  };
  assign drain_high_zero = (drain_word[29:3] == '0) && (drain_data[31:4] == '0);
  assign drain_matches = drain_high_zero && (drain_entry == ref_q[0]);

  // ---------------------------------------------------------------- cover state
  drained_t drained_q;         // stores drained since reset, saturating
  logic     flushed_q;         // a flush dropped a store since reset

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drained_q <= '0;
      flushed_q <= 1'b0;
    end else begin
      if (ref_drain_fire && drained_q != drained_t'(2 * Depth + 1)) begin
        drained_q <= drained_q + drained_t'(1);
      end
      if (flush_i && ref_count_q != ref_committed_q) begin
        flushed_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------- properties
  // verilog_format: off  (keeps the properties laid out by hand)
  a_drain_valid : assert property (@(posedge clk_i) !rst_ni ||
                                   drain_valid == (ref_committed_q != '0));
  a_drain_order : assert property (@(posedge clk_i) !rst_ni || !drain_valid || drain_matches);
  a_enq_ready : assert property (@(posedge clk_i) !rst_ni ||
                                 enq_ready == (ref_count_q != count_t'(Depth)));
  a_empty : assert property (@(posedge clk_i) !rst_ni || empty == (ref_count_q == '0));
  a_full : assert property (@(posedge clk_i) !rst_ni || full == (ref_count_q == count_t'(Depth)));

  // ---------------------------------------------------------------- covers
  c_full_committed : cover property (@(posedge clk_i) rst_ni &&
                                     ref_committed_q == count_t'(Depth) && enq_valid_i);
  c_drain_after_wrap : cover property (@(posedge clk_i) rst_ni && ref_drain_fire &&
                                       drained_q == drained_t'(Depth + 1));
  c_drain_after_flush : cover property (@(posedge clk_i) rst_ni && flushed_q && ref_drain_fire &&
                                        commit);
  // verilog_format: on
  // A drain, a commit and an enqueue need an uncommitted, a committed and a free entry.
  if (Depth > 2) begin : g_cover_three
    // verilog_format: off  (keeps the properties laid out by hand)
    c_drain_enq_commit : cover property (@(posedge clk_i) rst_ni && ref_drain_fire && commit &&
                                         ref_enq_fire);
    // verilog_format: on
  end

  // ---------------------------------------------------------------- the same, as concurrent SVA
  // Run in simulation by dv/formal/tb_formal_sim.sv; the proof reads with -DSYNTHESIS.
`ifndef SYNTHESIS
  // verilog_format: off  (keeps the properties laid out by hand)
  s_drain_valid : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                   drain_valid == (ref_committed_q != '0));
  s_drain_order : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                   drain_valid |-> drain_matches);
  s_enq_ready : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                 enq_ready == (ref_count_q != count_t'(Depth)));
  s_empty : assert property (@(posedge clk_i) disable iff (!rst_ni)
                             empty == (ref_count_q == '0));
  s_full : assert property (@(posedge clk_i) disable iff (!rst_ni)
                            full == (ref_count_q == count_t'(Depth)));
  // verilog_format: on
`endif

endmodule
