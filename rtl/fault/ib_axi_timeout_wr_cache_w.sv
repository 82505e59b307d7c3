// ib_axi_timeout_wr_cache_w: cache-side W order and the refusal register of the write half of
// an AXI master adapter.
//
// An order FIFO holds every AW taken from the cache, a slot's or the refused one, in the order
// the cache gives their W beats. The head takes the cache's W beats: a live slot's go to the
// port side (pass_*, taken only when that slot also heads the port-side order), an expired or
// absorbed slot's and the refused write's are taken and dropped at once. The head leaves with
// its beat that has WLAST. Nothing here waits for a beat owed to the pins (the padding of an
// expired or orphaned burst belongs to ib_axi_timeout_wr_port_w), so a write that the adapter
// completes itself never waits for the port. The refusal register holds one refused AW: its W
// beats are dropped, then its one SLVERR B is offered (ref_b_valid_o) until taken; its report
// waits until acknowledged. The core reset empties the order FIFO and the refusal register.
// Latency: none (the cache's WREADY is combinational from registers and the port side's
// skid-buffer flag). Handshakes: AXI4 W valid/ready toward the cache; pass_valid_o does not
// depend on pass_ready_i.
module ib_axi_timeout_wr_cache_w #(
  parameter type         w_t = logic,
  parameter int unsigned Slots = 4,
  parameter int unsigned IdW = 4,
  localparam int unsigned SlotW = (Slots > 1) ? $clog2(Slots) : 1
) (
  // ---------------------------------------------------------------- clock and reset
  input  logic             clk_i,
  input  logic             rst_ni,          // power-on reset
  input  logic             core_rst_i,      // the cache is in reset (power-on flop)
  // ---------------------------------------------------------------- AW order of the cache
  input  logic             aw_hs_i,         // an AW is taken from the cache
  input  logic             aw_refused_i,    // it is refused
  input  logic [SlotW-1:0] aw_slot_i,       // else its slot
  input  logic [IdW-1:0]   aw_id_i,         // its cache ID
  input  logic [31:0]      aw_addr_i,       // its AxADDR
  output logic             aw_ready_o,      // the order FIFO has room (not full)
  // ---------------------------------------------------------------- slot state
  input  logic [Slots-1:0] expired_i,       // the slot's beats are taken and dropped
  input  logic [Slots-1:0] absorbed_i,      // missing-response injection: beats dropped
  // ---------------------------------------------------------------- W from the cache
  input  logic             w_valid_i,
  input  w_t               w_i,
  output logic             w_ready_o,
  // ---------------------------------------------------------------- beats toward the port
  output logic             pass_valid_o,    // a beat of a live slot is offered
  output logic [SlotW-1:0] pass_slot_o,
  output w_t               pass_w_o,
  input  logic             pass_ready_i,    // the port side takes it
  // ---------------------------------------------------------------- beats taken
  output logic [Slots-1:0] take_vec_o,      // a beat of the slot was taken from the cache
  output logic             take_last_o,     // with WLAST
  output logic             take_pass_o,     // and passed to the port side
  // ---------------------------------------------------------------- refusal register
  output logic             ref_valid_o,     // a refused write is held
  output logic [IdW-1:0]   ref_cid_o,       // its cache ID
  output logic             ref_b_valid_o,   // its W beats are done: its B is due
  input  logic             ref_b_hs_i,      // its B was taken by the cache
  output logic             ref_rpt_o,       // refusal report pending
  output logic [31:0]      ref_addr_o,      // address of the reported refusal
  input  logic             ref_rpt_ack_i,
  // ---------------------------------------------------------------- for the parent's checks
  output logic             head_valid_o,
  output logic             head_ref_o,
  output logic [SlotW-1:0] head_slot_o
);
  typedef logic [SlotW-1:0] slot_t;

  typedef struct packed {
    logic  refused;   // the refusal register's write
    slot_t slot;
  } order_t;

  localparam int unsigned Depth = Slots + 1;
  localparam int unsigned CountW = $clog2(Depth + 1);

  if (Slots < 1) begin : g_bad_slots
    $fatal(1, "ib_axi_timeout_wr_cache_w: Slots must be at least 1, is %0d", Slots);
  end

  // ---------------------------------------------------------------------------------------------
  // Order FIFO: each slot once at most and the one refusal. The core reset empties it: the
  // cache gives no more beats of the writes it had begun.
  // ---------------------------------------------------------------------------------------------
  order_t            order_in;
  logic              head_valid;
  order_t            head;
  logic              head_pop;
  logic [CountW-1:0] order_count;

  assign order_in.refused = aw_refused_i;
  assign order_in.slot = aw_slot_i;

  ib_fifo #(
    .data_t     (order_t),
    .Depth      (Depth),
    .FallThrough(1'b0)
  ) u_order (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (core_rst_i),
    .in_valid_i (aw_hs_i),
    .in_ready_o (aw_ready_o),
    .in_data_i  (order_in),
    .out_valid_o(head_valid),
    .out_ready_i(head_pop),
    .out_data_o (head),
    .count_o    (order_count)
  );

  assign head_valid_o = head_valid;
  assign head_ref_o = head.refused;
  assign head_slot_o = head.slot;

  // ---------------------------------------------------------------------------------------------
  // The head's beats: passed while the slot is live, else taken and dropped at once
  // ---------------------------------------------------------------------------------------------
  logic head_live;
  logic take;

  assign head_live = head_valid && !head.refused && !expired_i[head.slot] &&
                     !absorbed_i[head.slot];
  assign pass_valid_o = head_live && w_valid_i && !core_rst_i;
  assign pass_slot_o = head.slot;
  assign pass_w_o = w_i;
  assign w_ready_o = head_valid && !core_rst_i && (head_live ? pass_ready_i : 1'b1);
  assign take = w_valid_i && w_ready_o;
  assign head_pop = take && w_i.last;

  always_comb begin
    for (int unsigned i = 0; i < Slots; i++) begin
      take_vec_o[i] = take && !head.refused && (head.slot == slot_t'(i));
    end
  end

  assign take_last_o = w_i.last;
  assign take_pass_o = take && head_live;

  // ---------------------------------------------------------------------------------------------
  // Refusal register: an AW whose W beats are taken and dropped, then one SLVERR B
  // ---------------------------------------------------------------------------------------------
  logic           ref_take;
  logic           ref_w_last;
  logic           ref_valid_q;
  logic           ref_w_done_q;
  logic           ref_rpt_q;
  logic [IdW-1:0] ref_cid_q;
  logic [31:0]    ref_addr_q;

  assign ref_take = aw_hs_i && aw_refused_i;
  assign ref_w_last = take && head.refused && w_i.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_valid_q <= 1'b0;
      ref_w_done_q <= 1'b0;
    end else if (core_rst_i) begin
      ref_valid_q <= 1'b0;
      ref_w_done_q <= 1'b0;
    end else if (ref_take) begin
      ref_valid_q <= 1'b1;
      ref_w_done_q <= 1'b0;
    end else begin
      if (ref_w_last) ref_w_done_q <= 1'b1;
      if (ref_b_hs_i) ref_valid_q <= 1'b0;
    end
  end

  // The report is kept until sent (also across a core reset); a refusal while one is pending is
  // not reported again.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_rpt_q <= 1'b0;
    end else if (ref_take && !ref_rpt_q) begin
      ref_rpt_q <= 1'b1;
    end else if (ref_rpt_ack_i) begin
      ref_rpt_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ref_take) begin
      ref_cid_q <= aw_id_i;
    end
    if (ref_take && !ref_rpt_q) begin
      ref_addr_q <= aw_addr_i;
    end
  end

  assign ref_valid_o = ref_valid_q;
  assign ref_cid_o = ref_cid_q;
  assign ref_b_valid_o = ref_valid_q && ref_w_done_q;
  assign ref_rpt_o = ref_rpt_q;
  assign ref_addr_o = ref_addr_q;

`ifndef SYNTHESIS
  // verilog_format: off  (keeps the assertions laid out by hand)
  // The order FIFO never overflows (each slot once, one refusal) and pops only a stored entry.
  a_order_room : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                  aw_hs_i |-> aw_ready_o);
  a_order_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                   order_count <= CountW'(Depth));
  a_pop_stored : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                  head_pop |-> head_valid);
  a_no_push_in_reset : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                        core_rst_i |-> !aw_hs_i);
  a_take_onehot : assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(take_vec_o));
  // One refusal at a time: a refused AW is taken only while the register is free, and a stored
  // refusal is the register's, whose W beats are not yet done.
  a_ref_free : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                ref_take |-> !ref_valid_q);
  a_ref_head : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                head_valid && head.refused |-> ref_valid_q && !ref_w_done_q);
  // A write completed here (refused, expired or absorbed) has its beats taken at once: it never
  // waits for the port side.
  a_sink_ready : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                  head_valid && !head_live && !core_rst_i |-> w_ready_o);
  // A refused write gets exactly one B: only after its last W beat, and none after it.
  a_ref_b_after_w : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                     ref_b_hs_i |-> ref_b_valid_o);
  a_ref_one_b : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                 ref_b_hs_i |=> !ref_valid_q);
  // verilog_format: on
`endif

endmodule
