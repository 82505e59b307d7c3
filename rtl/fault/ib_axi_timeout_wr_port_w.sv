// ib_axi_timeout_wr_port_w: port-side W order of the write half of an AXI master adapter.
//
// An order FIFO holds the slot and AxLEN of every AW sent toward the pins (aw_push_i, the cycle
// it enters the AW skid buffer), so W beats leave in the order of the AWs at the pins. The head
// owns the W skid buffer: a live head takes the cache's beats of its own slot (pass_*), an
// expired or orphaned head gets its missing beats made here (WSTRB = 0, WDATA = 0, WLAST on
// beat AxLEN + 1). The head leaves the FIFO with its last beat into the skid buffer. Nothing
// here is owed to the cache: refused writes and absorbed writes never enter this FIFO, and the
// cache-side order (ib_axi_timeout_wr_cache_w) never waits for a padding beat.
// Latency: a beat is at the pins the cycle after it enters the skid buffer.
// Handshakes: pass_valid_i/pass_ready_o (pass_ready_o does not depend on pass_valid_i); AXI4
// W valid/ready at the pins, WVALID and the W payload from flops.
module ib_axi_timeout_wr_port_w #(
  parameter type         w_t = logic,
  parameter int unsigned Slots = 4,
  localparam int unsigned SlotW = (Slots > 1) ? $clog2(Slots) : 1
) (
  // ---------------------------------------------------------------- clock and reset
  input  logic             clk_i,
  input  logic             rst_ni,          // power-on reset
  // ---------------------------------------------------------------- AW order at the pins
  input  logic             aw_push_i,       // an AW enters the AW skid buffer
  input  logic [SlotW-1:0] aw_slot_i,       // its slot
  input  logic [7:0]       aw_len_i,        // its AxLEN
  output logic             aw_ready_o,      // the order FIFO has room (not full)
  // ---------------------------------------------------------------- slot state
  input  logic [Slots-1:0] expired_i,       // the slot's own beats are no longer passed
  input  logic [Slots-1:0] orphan_i,        // issued before a core reset
  // ---------------------------------------------------------------- beats from the cache side
  input  logic             pass_valid_i,    // a cache beat of pass_slot_i is offered
  input  logic [SlotW-1:0] pass_slot_i,
  input  w_t               pass_w_i,
  output logic             pass_ready_o,    // it is taken into the skid buffer
  // ---------------------------------------------------------------- beats into the skid buffer
  output logic [Slots-1:0] push_vec_o,      // a beat of the slot entered the skid buffer
  output logic             push_last_o,     // with WLAST
  output logic             push_pad_o,      // a beat made here (not the cache's)
  // ---------------------------------------------------------------- W at the pins
  output logic             w_valid_o,
  output w_t               w_o,
  input  logic             w_ready_i,
  output logic [Slots-1:0] pin_vec_o,       // a beat of the slot was accepted at the pins
  output logic [Slots-1:0] stall_vec_o,     // a beat of the slot waits at the pins
  output logic             held_o,          // a W beat is presented and not accepted
  // ---------------------------------------------------------------- for the parent's checks
  output logic             head_valid_o,
  output logic [SlotW-1:0] head_slot_o
);
  typedef logic [SlotW-1:0] slot_t;

  typedef struct packed {
    slot_t      slot;
    logic [7:0] len;
  } order_t;

  typedef struct packed {
    w_t    w;
    slot_t slot;
  } w_out_t;

  localparam int unsigned CountW = $clog2(Slots + 1);

  if (Slots < 1) begin : g_bad_slots
    $fatal(1, "ib_axi_timeout_wr_port_w: Slots must be at least 1, is %0d", Slots);
  end

  // ---------------------------------------------------------------------------------------------
  // Order FIFO: one entry per slot at most (a slot is reused only after its last beat left)
  // ---------------------------------------------------------------------------------------------
  order_t            order_in;
  logic              head_valid;
  order_t            head;
  logic              head_pop;
  logic [CountW-1:0] order_count;

  assign order_in.slot = aw_slot_i;
  assign order_in.len = aw_len_i;

  ib_fifo #(
    .data_t     (order_t),
    .Depth      (Slots),
    .FallThrough(1'b0)
  ) u_order (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (aw_push_i),
    .in_ready_o (aw_ready_o),
    .in_data_i  (order_in),
    .out_valid_o(head_valid),
    .out_ready_i(head_pop),
    .out_data_o (head),
    .count_o    (order_count)
  );

  assign head_valid_o = head_valid;
  assign head_slot_o = head.slot;

  // ---------------------------------------------------------------------------------------------
  // The head's beats: passed from the cache while it is live, made here once it expired or was
  // orphaned. beats_q counts the head's beats sent into the skid buffer.
  // ---------------------------------------------------------------------------------------------
  logic       head_live;
  logic       head_pad;
  logic       skid_in_valid;
  logic       skid_in_ready;
  w_out_t     skid_in;
  logic       push;
  logic [7:0] beats_q;

  // A stored entry still owes beats: it leaves with its last one (the parent checks this).
  assign head_live = head_valid && !expired_i[head.slot] && !orphan_i[head.slot];
  assign head_pad = head_valid && (expired_i[head.slot] || orphan_i[head.slot]);
  assign pass_ready_o = head_live && (pass_slot_i == head.slot) && skid_in_ready;

  always_comb begin
    skid_in = '0;
    skid_in.slot = head.slot;
    if (head_live) begin
      skid_in.w = pass_w_i;
    end else begin
      skid_in.w.last = (beats_q == head.len);
    end
  end

  assign skid_in_valid = head_live ? (pass_valid_i && (pass_slot_i == head.slot)) : head_pad;
  assign push = skid_in_valid && skid_in_ready;
  assign head_pop = push && skid_in.w.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beats_q <= '0;
    end else if (head_pop) begin
      beats_q <= '0;
    end else if (push) begin
      beats_q <= beats_q + 8'd1;
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < Slots; i++) begin
      push_vec_o[i] = push && (head.slot == slot_t'(i));
    end
  end

  assign push_last_o = skid_in.w.last;
  assign push_pad_o = push && !head_live;

  // ---------------------------------------------------------------------------------------------
  // W skid buffer to the pins
  // ---------------------------------------------------------------------------------------------
  logic   w_out_valid;
  w_out_t w_out;

  ib_skid_buffer #(
    .data_t(w_out_t)
  ) u_w_skid (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (skid_in_valid),
    .in_ready_o (skid_in_ready),
    .in_data_i  (skid_in),
    .out_valid_o(w_out_valid),
    .out_ready_i(w_ready_i),
    .out_data_o (w_out)
  );

  assign w_valid_o = w_out_valid;
  assign w_o = w_out.w;
  assign held_o = w_out_valid;

  always_comb begin
    for (int unsigned i = 0; i < Slots; i++) begin
      pin_vec_o[i] = w_out_valid && w_ready_i && (w_out.slot == slot_t'(i));
      stall_vec_o[i] = w_out_valid && !w_ready_i && (w_out.slot == slot_t'(i));
    end
  end

`ifndef SYNTHESIS
  // verilog_format: off  (keeps the assertions laid out by hand)
  // The order FIFO never overflows (each slot is in it once at most) and pops only a stored
  // entry; a beat is pushed only for the head.
  a_order_room : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                  aw_push_i |-> aw_ready_o);
  a_order_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                   order_count <= CountW'(Slots));
  a_pop_stored : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                  head_pop |-> head_valid);
  a_push_head : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                 push |-> head_valid);
  a_push_onehot : assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(push_vec_o));
  // A cache beat is taken only for the live head.
  a_pass_head : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                 pass_valid_i && pass_ready_o |-> head_live &&
                                 (pass_slot_i == head.slot));
  // A padded burst has AxLEN + 1 beats: its counter never passes AxLEN.
  a_pad_count : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                 head_pad |-> beats_q <= head.len);
  // W at the pins: held and stable until accepted.
  a_w_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
                              w_valid_o && !w_ready_i |=> w_valid_o && $stable(w_o));
  // verilog_format: on
`endif

endmodule
