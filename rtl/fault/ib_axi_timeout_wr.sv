// ib_axi_timeout_wr: write half of an AXI timeout unit (AW, W and B channels).
//
// Holds one slot per outstanding write (Slots, one write per ID). A taken AW waits in a
// register until the port accepts it; W beats pass through a two-entry skid buffer in AW
// order. A slot without progress for limit_i cycles expires: the unit takes and drops the
// cache's remaining W beats, sends the beats the port still misses with WSTRB = 0, answers the
// cache with one SLVERR B, and quarantines the ID until the port's late B (dropped)
// (doc/fault.rst, "AXI timeout unit"). A B offered in the cycle the limit is reached wins.
// Latency: AW one cycle, W one cycle, B combinational. Handshakes: AXI4 valid/ready; a B
// offered to the cache is held stable until taken. Reports as in ib_axi_timeout_rd.
module ib_axi_timeout_wr #(
  parameter ib_pkg::ib_cfg_t Cfg = ib_pkg::IbCfgFtl,
  parameter type             req_t = logic,
  parameter type             rsp_t = logic,
  parameter type             ax_t = logic,
  parameter type             w_t = logic,
  parameter int unsigned     Slots = Cfg.AxiMaxReads,
  localparam int unsigned    IdW = Cfg.AxiIdWidth,
  localparam int unsigned    TmoW = ib_fault_pkg::TmoBits
) (
  // ---------------------------------------------------------------- clock and reset
  input  logic                     clk_i,
  input  logic                     rst_ni,
  // ---------------------------------------------------------------- cache side (AW, W, B)
  // The bundles carry all five channels; this half reads only the write channels.
  /* verilator lint_off UNUSEDSIGNAL */
  input  req_t                     slv_req_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output rsp_t                     slv_rsp_o,
  // ---------------------------------------------------------------- port side (AW, W, B)
  output req_t                     mst_req_o,
  /* verilator lint_off UNUSEDSIGNAL */
  input  rsp_t                     mst_rsp_i,
  /* verilator lint_on UNUSEDSIGNAL */
  // ---------------------------------------------------------------- configuration
  input  logic [TmoW-1:0]          limit_i,       // cycles, 0 disables
  input  ib_fault_pkg::axi_inj_e   inj_mode_i,    // armed injection for the next AW
  output logic                     take_o,        // an AW was taken from the cache
  // ---------------------------------------------------------------- reports
  output logic                     tmo_valid_o,
  output ib_if_pkg::ib_err_event_t tmo_event_o,
  input  logic                     tmo_ack_i,
  output logic                     oth_valid_o,
  output ib_if_pkg::ib_err_event_t oth_event_o,
  input  logic                     oth_ack_i
);
  import ib_pkg::*;
  import ib_if_pkg::*;
  import ib_fault_pkg::*;

  localparam int unsigned SlotW = (Slots > 1) ? $clog2(Slots) : 1;
  typedef logic [Slots-1:0] vec_t;
  typedef logic [SlotW-1:0] slot_t;

  if (Slots < 1) begin : g_bad_slots
    $fatal(1, "ib_axi_timeout_wr: ib_cfg_t.AxiMaxReads must be at least 1, is %0d", Slots);
  end

  function automatic vec_t lowest(vec_t v);
    return v & (~v + vec_t'(1));
  endfunction

  function automatic slot_t encode(vec_t onehot);
    slot_t idx;
    idx = '0;
    for (int unsigned i = 0; i < Slots; i++) begin
      if (onehot[i]) idx = idx | slot_t'(i);
    end
    return idx;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Slot state
  // ---------------------------------------------------------------------------------------------
  vec_t             valid_q;
  vec_t             port_done_q;     // the port's B came, or never will (absorbed write)
  vec_t             cache_done_q;    // the cache got its B
  vec_t             expired_q;
  vec_t             noaddr_q;        // the port has not accepted the AW (a dropped one: never)
  vec_t             absorbed_q;      // missing-response injection: nothing goes to the port
  vec_t             injected_q;
  vec_t             w_cache_done_q;  // the cache's last W beat was taken
  vec_t             w_port_done_q;   // the last W beat of the write went to the skid buffer
  vec_t             rpt_tmo_q;
  vec_t             rpt_err_q;
  vec_t             tmo_noaddr_q;
  logic [IdW-1:0]   id_q[Slots];
  logic [31:0]      addr_q[Slots];
  logic [7:0]       len_q[Slots];
  logic [7:0]       w_beats_q[Slots];    // W beats sent toward the port so far
  logic [1:0]       force_resp_q[Slots];
  logic [1:0]       err_resp_q[Slots];
  logic [TmoW-1:0]  cnt_q[Slots];

  // ---------------------------------------------------------------------------------------------
  // AW: allocation and the address register
  // ---------------------------------------------------------------------------------------------
  logic  aw_q_valid;
  ax_t   aw_q;
  slot_t aw_q_slot;
  logic  inj_drop;
  vec_t  free_vec;
  vec_t  alloc_vec;
  slot_t alloc_slot;
  vec_t  id_match;
  logic  can_alloc;
  logic  aw_ready;
  logic  port_aw_hs;

  assign inj_drop = (inj_mode_i == AXI_INJ_DROP);
  assign free_vec = ~valid_q;
  assign alloc_vec = lowest(free_vec);
  assign alloc_slot = encode(alloc_vec);

  always_comb begin
    for (int unsigned i = 0; i < Slots; i++) begin
      id_match[i] = valid_q[i] && (id_q[i] == slv_req_i.aw.id);
    end
  end

  assign port_aw_hs = aw_q_valid && mst_rsp_i.aw_ready;
  assign can_alloc = (free_vec != '0) && (id_match == '0);
  assign aw_ready = can_alloc && (inj_drop || !aw_q_valid || mst_rsp_i.aw_ready);
  assign take_o = slv_req_i.aw_valid && aw_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_q_valid <= 1'b0;
    end else if (take_o && !inj_drop) begin
      aw_q_valid <= 1'b1;
    end else if (port_aw_hs) begin
      aw_q_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_o && !inj_drop) begin
      aw_q <= slv_req_i.aw;
      aw_q_slot <= alloc_slot;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // W: beats in AW order. The head of the order FIFO owns the W channel.
  // ---------------------------------------------------------------------------------------------
  logic  head_valid;
  slot_t head;
  logic  head_pop;
  logic  order_in_ready;
  logic  w_pass;        // the head is live: the cache's beats go to the port
  logic  w_sink;        // the head expired or is absorbed: the cache's beats are dropped
  logic  w_pad;         // the head expired: the unit sends the port's missing beats
  logic  skid_in_valid;
  logic  skid_in_ready;
  w_t    skid_in;
  w_t    pad_beat;
  logic  cache_w_hs;
  logic  skid_push;

  ib_fifo #(
    .data_t     (slot_t),
    .Depth      (Slots),
    .FallThrough(1'b0)
  ) u_order (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (take_o),
    .in_ready_o (order_in_ready),
    .in_data_i  (alloc_slot),
    .out_valid_o(head_valid),
    .out_ready_i(head_pop),
    .out_data_o (head),
    .count_o    ()
  );

  assign w_pass = head_valid && !expired_q[head] && !absorbed_q[head] && !w_cache_done_q[head];
  assign w_sink = head_valid && (expired_q[head] || absorbed_q[head]) && !w_cache_done_q[head];
  assign w_pad = head_valid && expired_q[head] && !absorbed_q[head] && !w_port_done_q[head];

  always_comb begin
    pad_beat = '0;
    pad_beat.last = (w_beats_q[head] == len_q[head]);
  end

  assign skid_in_valid = w_pass ? slv_req_i.w_valid : w_pad;
  assign skid_in = w_pass ? slv_req_i.w : pad_beat;
  assign skid_push = skid_in_valid && skid_in_ready;
  assign cache_w_hs = slv_req_i.w_valid && (w_pass ? skid_in_ready : w_sink);

  logic w_out_valid;
  w_t   w_out;

  ib_skid_buffer #(
    .data_t(w_t)
  ) u_w_skid (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (skid_in_valid),
    .in_ready_o (skid_in_ready),
    .in_data_i  (skid_in),
    .out_valid_o(w_out_valid),
    .out_ready_i(mst_rsp_i.w_ready),
    .out_data_o (w_out)
  );

  // ---------------------------------------------------------------------------------------------
  // B from the port: which slot it belongs to
  // ---------------------------------------------------------------------------------------------
  vec_t  hit_vec;
  logic  hit;
  slot_t hit_slot;
  logic  drop_b;
  logic  stray_b;
  logic  fwd_ok;

  always_comb begin
    for (int unsigned i = 0; i < Slots; i++) begin
      hit_vec[i] = mst_rsp_i.b_valid && valid_q[i] && !port_done_q[i] && !noaddr_q[i] &&
                   (id_q[i] == mst_rsp_i.b.id);
    end
  end

  assign hit = (hit_vec != '0);
  assign hit_slot = encode(hit_vec);
  assign stray_b = mst_rsp_i.b_valid && !hit;
  assign drop_b = stray_b || (hit && expired_q[hit_slot]);
  assign fwd_ok = hit && !expired_q[hit_slot];

  // ---------------------------------------------------------------------------------------------
  // B to the cache: a completion B of an expired write (after its last W), or the port's B.
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    BSEL_NONE  = 2'd0,
    BSEL_PORT  = 2'd1,
    BSEL_SYNTH = 2'd2
  } bsel_e;

  bsel_e bsel_q;
  slot_t bsel_slot_q;
  bsel_e bsel;
  slot_t synth_slot;
  vec_t  synth_cand;
  logic  slv_b_hs;

  assign synth_cand = valid_q & expired_q & ~cache_done_q & w_cache_done_q;

  always_comb begin
    bsel = BSEL_NONE;
    synth_slot = encode(lowest(synth_cand));
    if (bsel_q == BSEL_SYNTH) begin
      bsel = BSEL_SYNTH;
      synth_slot = bsel_slot_q;
    end else if (bsel_q == BSEL_PORT) begin
      bsel = BSEL_PORT;
    end else if (synth_cand != '0) begin
      bsel = BSEL_SYNTH;
    end else if (fwd_ok) begin
      bsel = BSEL_PORT;
    end
  end

  assign slv_b_hs = (bsel != BSEL_NONE) && slv_req_i.b_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bsel_q <= BSEL_NONE;
    end else begin
      bsel_q <= slv_b_hs ? BSEL_NONE : bsel;
    end
  end

  always_ff @(posedge clk_i) begin
    if (bsel == BSEL_SYNTH) begin
      bsel_slot_q <= synth_slot;
    end
  end

  always_comb begin
    slv_rsp_o = '0;
    slv_rsp_o.aw_ready = aw_ready;
    slv_rsp_o.w_ready = w_pass ? skid_in_ready : w_sink;
    slv_rsp_o.b_valid = (bsel != BSEL_NONE);
    if (bsel == BSEL_SYNTH) begin
      slv_rsp_o.b.id = id_q[synth_slot];
      slv_rsp_o.b.resp = AXI_RESP_SLVERR;
    end else if (bsel == BSEL_PORT) begin
      slv_rsp_o.b = mst_rsp_i.b;
      if (force_resp_q[hit_slot] != AXI_RESP_OKAY) begin
        slv_rsp_o.b.resp = force_resp_q[hit_slot];
      end
    end
  end

  always_comb begin
    mst_req_o = '0;
    mst_req_o.aw_valid = aw_q_valid;
    mst_req_o.aw = aw_q_valid ? aw_q : '0;
    mst_req_o.w_valid = w_out_valid;
    mst_req_o.w = w_out_valid ? w_out : '0;
    mst_req_o.b_ready = drop_b || ((bsel == BSEL_PORT) && slv_req_i.b_ready);
  end

  // ---------------------------------------------------------------------------------------------
  // Per-slot next state
  // ---------------------------------------------------------------------------------------------
  vec_t fwd_hs_vec;
  vec_t synth_hs_vec;
  vec_t drop_hs_vec;      // the late B of an expired write was taken and dropped
  vec_t w_cache_vec;      // a W beat of the slot was taken from the cache
  vec_t w_push_vec;       // a W beat of the slot went into the skid buffer
  vec_t progress_vec;
  vec_t counting_vec;
  vec_t expire_vec;
  vec_t err_first_vec;
  vec_t port_done_d;
  vec_t cache_done_d;
  vec_t w_cache_done_d;
  vec_t w_port_done_d;
  vec_t rpt_tmo_d;
  vec_t rpt_err_d;
  vec_t tmo_pick;
  vec_t err_pick;
  logic [1:0] fwd_resp;

  assign fwd_resp = slv_rsp_o.b.resp;

  always_comb begin
    for (int unsigned i = 0; i < Slots; i++) begin
      fwd_hs_vec[i] = slv_b_hs && (bsel == BSEL_PORT) && hit_vec[i];
      synth_hs_vec[i] = slv_b_hs && (bsel == BSEL_SYNTH) && (synth_slot == slot_t'(i));
      drop_hs_vec[i] = hit_vec[i] && expired_q[i];
      w_cache_vec[i] = cache_w_hs && (head == slot_t'(i));
      w_push_vec[i] = skid_push && (head == slot_t'(i));
      progress_vec[i] = (w_cache_vec[i] && w_pass) ||
                        (port_aw_hs && (aw_q_slot == slot_t'(i)));
      counting_vec[i] = valid_q[i] && !expired_q[i] && !cache_done_q[i];
      expire_vec[i] = counting_vec[i] && !hit_vec[i] && (limit_i != '0) &&
                      (cnt_q[i] >= limit_i);
      err_first_vec[i] = fwd_hs_vec[i] && fwd_resp[1];
      port_done_d[i] = port_done_q[i] || fwd_hs_vec[i] || drop_hs_vec[i];
      cache_done_d[i] = cache_done_q[i] || fwd_hs_vec[i] || synth_hs_vec[i];
      w_cache_done_d[i] = w_cache_done_q[i] || (w_cache_vec[i] && slv_req_i.w.last);
      w_port_done_d[i] = w_port_done_q[i] || (w_push_vec[i] && skid_in.last);
      rpt_tmo_d[i] = expire_vec[i] || (rpt_tmo_q[i] && !(tmo_ack_i && tmo_pick[i]));
      rpt_err_d[i] = err_first_vec[i] || (rpt_err_q[i] && !(oth_ack_i && err_pick[i]));
    end
  end

  assign head_pop = head_valid && w_cache_done_d[head] && w_port_done_d[head];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      for (int unsigned i = 0; i < Slots; i++) begin
        if (take_o && alloc_vec[i]) begin
          valid_q[i] <= 1'b1;
        end else if (port_done_d[i] && cache_done_d[i] && w_cache_done_d[i] &&
                     w_port_done_d[i] && !rpt_tmo_d[i] && !rpt_err_d[i]) begin
          valid_q[i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_done_q <= '0;
      cache_done_q <= '0;
      expired_q <= '0;
      noaddr_q <= '0;
      absorbed_q <= '0;
      injected_q <= '0;
      w_cache_done_q <= '0;
      w_port_done_q <= '0;
      rpt_tmo_q <= '0;
      rpt_err_q <= '0;
      tmo_noaddr_q <= '0;
    end else begin
      for (int unsigned i = 0; i < Slots; i++) begin
        if (take_o && alloc_vec[i]) begin
          port_done_q[i] <= inj_drop;
          cache_done_q[i] <= 1'b0;
          expired_q[i] <= 1'b0;
          noaddr_q[i] <= 1'b1;
          absorbed_q[i] <= inj_drop;
          injected_q[i] <= (inj_mode_i != AXI_INJ_NONE);
          w_cache_done_q[i] <= 1'b0;
          w_port_done_q[i] <= inj_drop;
          rpt_tmo_q[i] <= 1'b0;
          rpt_err_q[i] <= 1'b0;
          tmo_noaddr_q[i] <= 1'b0;
        end else begin
          port_done_q[i] <= port_done_d[i];
          cache_done_q[i] <= cache_done_d[i];
          w_cache_done_q[i] <= w_cache_done_d[i];
          w_port_done_q[i] <= w_port_done_d[i];
          rpt_tmo_q[i] <= rpt_tmo_d[i];
          rpt_err_q[i] <= rpt_err_d[i];
          if (expire_vec[i]) begin
            expired_q[i] <= 1'b1;
            tmo_noaddr_q[i] <= noaddr_q[i];
          end
          if (port_aw_hs && (aw_q_slot == slot_t'(i))) begin
            noaddr_q[i] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < Slots; i++) begin
      if (take_o && alloc_vec[i]) begin
        id_q[i] <= slv_req_i.aw.id;
        addr_q[i] <= slv_req_i.aw.addr;
        len_q[i] <= slv_req_i.aw.len;
        force_resp_q[i] <= (inj_mode_i == AXI_INJ_SLVERR) ? AXI_RESP_SLVERR :
                           (inj_mode_i == AXI_INJ_DECERR) ? AXI_RESP_DECERR : AXI_RESP_OKAY;
      end
      if (err_first_vec[i]) begin
        err_resp_q[i] <= fwd_resp;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < Slots; i++) begin
      if (take_o && alloc_vec[i]) begin
        w_beats_q[i] <= '0;
      end else if (w_push_vec[i]) begin
        w_beats_q[i] <= w_beats_q[i] + 8'd1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < Slots; i++) begin
        cnt_q[i] <= '0;
      end
    end else begin
      for (int unsigned i = 0; i < Slots; i++) begin
        if ((take_o && alloc_vec[i]) || progress_vec[i]) begin
          cnt_q[i] <= TmoW'(1);
        end else if (counting_vec[i] && !hit_vec[i] && (cnt_q[i] != '1)) begin
          cnt_q[i] <= cnt_q[i] + TmoW'(1);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stray responses
  // ---------------------------------------------------------------------------------------------
  logic           stray_q;
  logic [IdW-1:0] stray_id_q;
  logic [1:0]     stray_resp_q;
  logic           stray_pick;
  logic           stray_load;

  assign stray_load = stray_b && (!stray_q || (oth_ack_i && stray_pick));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stray_q <= 1'b0;
    end else if (stray_load) begin
      stray_q <= 1'b1;
    end else if (oth_ack_i && stray_pick) begin
      stray_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stray_load) begin
      stray_id_q <= mst_rsp_i.b.id;
      stray_resp_q <= mst_rsp_i.b.resp;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Reports to the parent
  // ---------------------------------------------------------------------------------------------
  slot_t tmo_idx;
  slot_t err_idx;

  assign tmo_pick = lowest(rpt_tmo_q);
  assign err_pick = lowest(rpt_err_q);
  assign stray_pick = (rpt_err_q == '0) && stray_q;
  assign tmo_idx = encode(tmo_pick);
  assign err_idx = encode(err_pick);
  assign tmo_valid_o = (rpt_tmo_q != '0);
  assign oth_valid_o = (rpt_err_q != '0) || stray_q;

  always_comb begin
    tmo_event_o = '0;
    tmo_event_o.uncorrected = 1'b1;
    tmo_event_o.src = ERR_SRC_AXI_TIMEOUT;
    tmo_event_o.addr = addr_q[tmo_idx];
    tmo_event_o.id = 4'(id_q[tmo_idx]);
    tmo_event_o.syndrome[1:0] = AXI_RESP_SLVERR;
    tmo_event_o.syndrome[AxiSynInjected] = injected_q[tmo_idx];
    tmo_event_o.syndrome[AxiSynNoAddr] = tmo_noaddr_q[tmo_idx];
  end

  always_comb begin
    oth_event_o = '0;
    oth_event_o.uncorrected = 1'b1;
    oth_event_o.src = ERR_SRC_AXI_WRITE;
    if (rpt_err_q != '0) begin
      oth_event_o.addr = addr_q[err_idx];
      oth_event_o.id = 4'(id_q[err_idx]);
      oth_event_o.syndrome[1:0] = err_resp_q[err_idx];
      oth_event_o.syndrome[AxiSynInjected] = (force_resp_q[err_idx] != AXI_RESP_OKAY);
    end else begin
      oth_event_o.id = 4'(stray_id_q);
      oth_event_o.syndrome[1:0] = stray_resp_q;
      oth_event_o.syndrome[AxiSynStray] = 1'b1;
    end
  end

`ifndef SYNTHESIS
  // verilog_format: off  (keeps the assertions laid out by hand)
  a_b_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
                              slv_rsp_o.b_valid && !slv_req_i.b_ready |=>
                              slv_rsp_o.b_valid && $stable(slv_rsp_o.b));
  a_aw_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
                               mst_req_o.aw_valid && !mst_rsp_i.aw_ready |=>
                               mst_req_o.aw_valid && $stable(mst_req_o.aw));
  a_w_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
                              mst_req_o.w_valid && !mst_rsp_i.w_ready |=>
                              mst_req_o.w_valid && $stable(mst_req_o.w));
  // The cache holds its AW and W and the port its B, stable, until taken.
  a_slv_aw_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                   slv_req_i.aw_valid && !slv_rsp_o.aw_ready |=>
                                   slv_req_i.aw_valid && $stable(slv_req_i.aw));
  a_slv_w_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                  slv_req_i.w_valid && !slv_rsp_o.w_ready |=>
                                  slv_req_i.w_valid && $stable(slv_req_i.w));
  a_mst_b_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                  mst_rsp_i.b_valid && !mst_req_o.b_ready |=>
                                  mst_rsp_i.b_valid && $stable(mst_rsp_i.b));
  // The order FIFO has a place for every slot.
  a_order_room : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                  take_o |-> order_in_ready);
  a_hit_onehot : assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(hit_vec));
  a_no_second_completion : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                            (cache_done_q & (fwd_hs_vec | synth_hs_vec)) == '0);
  // verilog_format: on
`endif

endmodule
