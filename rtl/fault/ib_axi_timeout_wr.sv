// ib_axi_timeout_wr: write half of an AXI master adapter (AW, W and B channels).
//
// One slot per outstanding write (Slots). A taken AW gets a free pin ID (id_alloc_i) and goes
// to the pins through a skid buffer; B comes from the pins through a skid buffer and is mapped
// back to the cache's ID. The cache's W beats follow the cache's AW order
// (ib_axi_timeout_wr_cache_w, with the refusal register), the port's W beats the AW order at
// the pins (ib_axi_timeout_wr_port_w): a beat owed to the port never holds one owed to the
// cache. A slot without progress for its limit expires (hs_limit_i while its AW or a W beat of
// it waits at the pins, else rsp_limit_i): the cache's remaining W beats are taken and dropped,
// the port's missing beats are sent with WSTRB = 0, the cache gets one SLVERR B and the pin ID
// is quarantined until the late B (dropped) or a software release. While isolated_i, or while
// every slot is quarantined, an AW is refused: W beats dropped, one SLVERR B. core_rst_i
// orphans every slot: its missing W beats are sent with WSTRB = 0 (a fatal report after the
// reset) and its B is dropped (doc/fault.rst, "AXI master adapters"). Latency: AW and W one
// cycle to the pins, B one cycle from the pins. Handshakes: AXI4 valid/ready on both sides;
// every pin output from a flop. Reports as in ib_axi_timeout_rd.
module ib_axi_timeout_wr #(
  parameter ib_pkg::ib_cfg_t Cfg = ib_pkg::IbCfgFtl,
  parameter type             req_t = logic,
  parameter type             rsp_t = logic,
  parameter type             ax_t = logic,
  parameter type             w_t = logic,
  parameter type             b_t = logic,
  parameter int unsigned     Slots = Cfg.AxiMaxReads,
  localparam int unsigned    IdW = Cfg.AxiIdWidth,
  localparam int unsigned    Ids = 2 ** IdW,
  localparam int unsigned    TmoW = ib_fault_pkg::TmoBits
) (
  // ---------------------------------------------------------------- clock and reset
  input  logic                     clk_i,
  input  logic                     rst_ni,        // power-on reset
  input  logic                     core_rst_i,    // the cache is in reset (power-on flop)
  // ---------------------------------------------------------------- cache side (AW, W, B)
  // The bundles carry all five channels; this half reads only the write channels.
  /* verilator lint_off UNUSEDSIGNAL */
  input  req_t                     slv_req_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output rsp_t                     slv_rsp_o,
  // ---------------------------------------------------------------- pin side (AW, W, B)
  output req_t                     mst_req_o,
  /* verilator lint_off UNUSEDSIGNAL */
  input  rsp_t                     mst_rsp_i,
  /* verilator lint_on UNUSEDSIGNAL */
  // ---------------------------------------------------------------- pin IDs
  input  logic                     id_avail_i,
  input  logic [IdW-1:0]           id_alloc_i,
  output logic [Ids-1:0]           id_busy_o,
  output logic [Ids-1:0]           id_quar_o,
  input  logic [Ids-1:0]           id_release_i,
  // ---------------------------------------------------------------- configuration, state
  input  logic [TmoW-1:0]          rsp_limit_i,
  input  logic [TmoW-1:0]          hs_limit_i,
  input  ib_fault_pkg::axi_inj_e   inj_mode_i,    // armed injection for the next AW
  output logic                     take_o,        // an AW was taken into a slot
  input  logic                     isolated_i,
  output logic                     iso_set_o,     // an AW or a W beat was not accepted in time
  output logic                     held_o,        // an AW or a W beat is presented, not accepted
  output logic                     late_o,        // a late B came (dropped)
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

  if (Slots < 1 || Slots > Ids / 2) begin : g_bad_slots
    $fatal(1, "ib_axi_timeout_wr: Slots must be 1 to %0d, is %0d", Ids / 2, Slots);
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
  vec_t             port_done_q;     // the port's B came, or never will
  vec_t             cache_done_q;    // the cache got its B, or was reset
  vec_t             expired_q;
  vec_t             orphan_q;        // issued before a core reset: B absorbed
  vec_t             noaddr_q;        // the port has not accepted the AW (a dropped one: never)
  vec_t             absorbed_q;      // missing-response injection: nothing goes to the port
  vec_t             injected_q;
  vec_t             w_cache_done_q;  // the cache's last W beat was taken, or never comes
  vec_t             w_port_done_q;   // the last W beat of the write went to the skid buffer
  vec_t             cut_q;           // W beats were padded after a core reset: data lost
  vec_t             rpt_tmo_q;
  vec_t             rpt_oth_q;
  vec_t             tmo_noaddr_q;
  vec_t             tmo_wchan_q;
  logic [IdW-1:0]   cid_q[Slots];
  logic [IdW-1:0]   pid_q[Slots];
  logic [31:0]      addr_q[Slots];
  logic [1:0]       force_resp_q[Slots];
  logic [6:0]       oth_syn_q[Slots];
  logic             oth_fatal_q[Slots];
  logic [TmoW-1:0]  cnt_q[Slots];

  vec_t quar_vec;

  assign quar_vec = valid_q & expired_q & ~port_done_q;

  always_comb begin
    id_busy_o = '0;
    id_quar_o = '0;
    for (int unsigned i = 0; i < Slots; i++) begin
      if (valid_q[i]) id_busy_o[pid_q[i]] = 1'b1;
      if (quar_vec[i] && !absorbed_q[i]) id_quar_o[pid_q[i]] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // AW: allocation, refusal and the skid buffer to the pins
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    ax_t   ax;
    slot_t slot;
  } aw_out_t;

  logic    inj_drop;
  vec_t    free_vec;
  vec_t    alloc_vec;
  slot_t   alloc_slot;
  vec_t    id_match;
  logic    all_quar;
  logic    refuse;
  logic    ref_match;
  logic    aw_skid_ready;
  logic    order_in_ready;     // the cache-side W order has room
  logic    port_order_ready;   // the port-side W order has room
  logic    aw_ready;
  logic    aw_hs;
  logic    ref_take;
  logic    aw_push;
  aw_out_t aw_in;
  aw_out_t aw_out;
  logic    aw_out_valid;
  logic    pin_aw_hs;
  logic    ref_valid;          // the refusal register holds a write
  logic [IdW-1:0] ref_cid;

  assign inj_drop = (inj_mode_i == AXI_INJ_DROP);
  assign free_vec = ~valid_q;
  assign alloc_vec = lowest(free_vec);
  assign alloc_slot = encode(alloc_vec);
  assign all_quar = (quar_vec == '1);

  always_comb begin
    for (int unsigned i = 0; i < Slots; i++) begin
      id_match[i] = valid_q[i] && !orphan_q[i] && !cache_done_q[i] && (cid_q[i] == slv_req_i.aw.id);
    end
  end

  assign refuse = isolated_i || all_quar;
  // The refusal being answered holds its cache ID like a slot.
  assign ref_match = ref_valid && (ref_cid == slv_req_i.aw.id);
  always_comb begin
    aw_ready = 1'b0;
    if (!core_rst_i && (id_match == '0) && !ref_match && order_in_ready) begin
      if (refuse) begin
        aw_ready = !ref_valid;
      end else begin
        aw_ready = (free_vec != '0) && id_avail_i &&
                   (inj_drop || (aw_skid_ready && port_order_ready));
      end
    end
  end

  assign aw_hs = slv_req_i.aw_valid && aw_ready;
  assign ref_take = aw_hs && refuse;
  assign take_o = aw_hs && !refuse;
  assign aw_push = take_o && !inj_drop;

  always_comb begin
    aw_in.ax = slv_req_i.aw;
    aw_in.ax.id = id_alloc_i;
    aw_in.slot = alloc_slot;
  end

  ib_skid_buffer #(
    .data_t(aw_out_t)
  ) u_aw_skid (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (aw_push),
    .in_ready_o (aw_skid_ready),
    .in_data_i  (aw_in),
    .out_valid_o(aw_out_valid),
    .out_ready_i(mst_rsp_i.aw_ready),
    .out_data_o (aw_out)
  );

  assign pin_aw_hs = aw_out_valid && mst_rsp_i.aw_ready;

  // ---------------------------------------------------------------------------------------------
  // W: the cache's beats in the cache's AW order, the port's beats in the AW order at the pins.
  // A live slot's beat passes when the slot heads both orders; a refused, expired or absorbed
  // write's beats are dropped at once, and the port side pads expired and orphaned bursts on
  // its own, so nothing owed to the port holds what is owed to the cache.
  // ---------------------------------------------------------------------------------------------
  logic              w_pass_valid;
  logic [SlotW-1:0]  w_pass_slot;
  w_t                w_pass_w;
  logic              w_pass_ready;
  vec_t              w_cache_vec;      // a W beat of the slot was taken from the cache
  logic              w_cache_last;
  logic              w_cache_pass;     // the beat taken was passed toward the port
  vec_t              w_push_vec;       // a W beat of the slot went into the W skid buffer
  logic              w_push_last;
  logic              w_push_pad;       // the beat pushed was made by the unit (WSTRB = 0)
  vec_t              w_pin_vec;        // a W beat of the slot was accepted at the pins
  vec_t              w_stall_vec;      // a W beat of the slot waits at the pins
  logic              w_held;           // a W beat waits at the pins
  logic              slv_w_ready;      // WREADY to the cache
  logic              mst_w_valid;      // WVALID at the pins
  w_t                mst_w;
  logic              ref_b_valid;      // the refused write's B is due
  logic              ref_hs;
  logic              ref_rpt;
  logic              ref_rpt_ack;
  logic [31:0]       ref_addr;
  logic              cw_head_valid;
  logic              cw_head_ref;
  slot_t             cw_head;
  logic              pw_head_valid;
  slot_t             pw_head;

  ib_axi_timeout_wr_cache_w #(
    .w_t  (w_t),
    .Slots(Slots),
    .IdW  (IdW)
  ) u_cache_w (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .core_rst_i   (core_rst_i),
    .aw_hs_i      (aw_hs),
    .aw_refused_i (refuse),
    .aw_slot_i    (alloc_slot),
    .aw_id_i      (slv_req_i.aw.id),
    .aw_addr_i    (slv_req_i.aw.addr),
    .aw_ready_o   (order_in_ready),
    .expired_i    (expired_q),
    .absorbed_i   (absorbed_q),
    .w_valid_i    (slv_req_i.w_valid),
    .w_i          (slv_req_i.w),
    .w_ready_o    (slv_w_ready),
    .pass_valid_o (w_pass_valid),
    .pass_slot_o  (w_pass_slot),
    .pass_w_o     (w_pass_w),
    .pass_ready_i (w_pass_ready),
    .take_vec_o   (w_cache_vec),
    .take_last_o  (w_cache_last),
    .take_pass_o  (w_cache_pass),
    .ref_valid_o  (ref_valid),
    .ref_cid_o    (ref_cid),
    .ref_b_valid_o(ref_b_valid),
    .ref_b_hs_i   (ref_hs),
    .ref_rpt_o    (ref_rpt),
    .ref_addr_o   (ref_addr),
    .ref_rpt_ack_i(ref_rpt_ack),
    .head_valid_o (cw_head_valid),
    .head_ref_o   (cw_head_ref),
    .head_slot_o  (cw_head)
  );

  ib_axi_timeout_wr_port_w #(
    .w_t  (w_t),
    .Slots(Slots)
  ) u_port_w (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .aw_push_i   (aw_push),
    .aw_slot_i   (alloc_slot),
    .aw_len_i    (slv_req_i.aw.len),
    .aw_ready_o  (port_order_ready),
    .expired_i   (expired_q),
    .orphan_i    (orphan_q),
    .pass_valid_i(w_pass_valid),
    .pass_slot_i (w_pass_slot),
    .pass_w_i    (w_pass_w),
    .pass_ready_o(w_pass_ready),
    .push_vec_o  (w_push_vec),
    .push_last_o (w_push_last),
    .push_pad_o  (w_push_pad),
    .w_valid_o   (mst_w_valid),
    .w_o         (mst_w),
    .w_ready_i   (mst_rsp_i.w_ready),
    .pin_vec_o   (w_pin_vec),
    .stall_vec_o (w_stall_vec),
    .held_o      (w_held),
    .head_valid_o(pw_head_valid),
    .head_slot_o (pw_head)
  );

  assign held_o = aw_out_valid || w_held;

  // ---------------------------------------------------------------------------------------------
  // B from the pins through a skid buffer: BREADY is the skid register's free flag
  // ---------------------------------------------------------------------------------------------
  logic  b_valid;
  b_t    b_beat;
  logic  b_pop;
  logic  b_ready_pin;
  vec_t  hit_vec;
  logic  hit;
  slot_t hit_slot;
  logic  drop_b;
  logic  stray_b;
  logic  fwd_ok;

  ib_skid_buffer #(
    .data_t(b_t)
  ) u_b_skid (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (mst_rsp_i.b_valid),
    .in_ready_o (b_ready_pin),
    .in_data_i  (mst_rsp_i.b),
    .out_valid_o(b_valid),
    .out_ready_i(b_pop),
    .out_data_o (b_beat)
  );

  always_comb begin
    for (int unsigned i = 0; i < Slots; i++) begin
      hit_vec[i] = b_valid && valid_q[i] && !port_done_q[i] && !noaddr_q[i] &&
                   (pid_q[i] == b_beat.id);
    end
  end

  assign hit = (hit_vec != '0);
  assign hit_slot = encode(hit_vec);
  assign stray_b = b_valid && !hit;
  assign drop_b = stray_b ||
                  (hit && (expired_q[hit_slot] || orphan_q[hit_slot] || cache_done_q[hit_slot]));
  assign fwd_ok = hit && !expired_q[hit_slot] && !orphan_q[hit_slot] &&
                  !cache_done_q[hit_slot] && !core_rst_i;

  // ---------------------------------------------------------------------------------------------
  // B to the cache: a completion B of an expired write (after its last W), the refusal's B, or
  // the port's B
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    BSEL_NONE  = 2'd0,
    BSEL_PORT  = 2'd1,
    BSEL_SYNTH = 2'd2,
    BSEL_REF   = 2'd3
  } bsel_e;

  bsel_e          bsel_q;
  slot_t          bsel_slot_q;
  bsel_e          bsel;
  slot_t          synth_slot;
  vec_t           synth_cand;
  logic           slv_b_hs;

  assign synth_cand = valid_q & expired_q & ~cache_done_q & ~orphan_q & w_cache_done_q;

  always_comb begin
    bsel = BSEL_NONE;
    synth_slot = encode(lowest(synth_cand));
    if (core_rst_i) begin
      bsel = BSEL_NONE;
    end else if (bsel_q == BSEL_SYNTH) begin
      bsel = BSEL_SYNTH;
      synth_slot = bsel_slot_q;
    end else if (bsel_q != BSEL_NONE) begin
      bsel = bsel_q;
    end else if (synth_cand != '0) begin
      bsel = BSEL_SYNTH;
    end else if (ref_b_valid) begin
      bsel = BSEL_REF;
    end else if (fwd_ok) begin
      bsel = BSEL_PORT;
    end
  end

  assign slv_b_hs = (bsel != BSEL_NONE) && slv_req_i.b_ready;
  assign b_pop = drop_b || ((bsel == BSEL_PORT) && slv_req_i.b_ready);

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
    slv_rsp_o.w_ready = slv_w_ready;
    slv_rsp_o.b_valid = (bsel != BSEL_NONE);
    unique case (bsel)
      BSEL_SYNTH: begin
        slv_rsp_o.b.id = cid_q[synth_slot];
        slv_rsp_o.b.resp = AXI_RESP_SLVERR;
      end
      BSEL_REF: begin
        slv_rsp_o.b.id = ref_cid;
        slv_rsp_o.b.resp = AXI_RESP_SLVERR;
      end
      BSEL_PORT: begin
        slv_rsp_o.b = b_beat;
        slv_rsp_o.b.id = cid_q[hit_slot];
        if (force_resp_q[hit_slot] != AXI_RESP_OKAY) begin
          slv_rsp_o.b.resp = force_resp_q[hit_slot];
        end
      end
      default: ;
    endcase
  end

  always_comb begin
    mst_req_o = '0;
    mst_req_o.aw_valid = aw_out_valid;
    mst_req_o.aw = aw_out.ax;
    mst_req_o.w_valid = mst_w_valid;
    mst_req_o.w = mst_w;
    mst_req_o.b_ready = b_ready_pin;
  end

  // The refusal register (in u_cache_w) is free again once its B is taken.
  assign ref_hs = slv_b_hs && (bsel == BSEL_REF);

  // ---------------------------------------------------------------------------------------------
  // Per-slot next state
  // ---------------------------------------------------------------------------------------------
  vec_t fwd_hs_vec;
  vec_t synth_hs_vec;
  vec_t drop_hs_vec;      // a B of the slot was taken from the port and dropped
  vec_t pin_aw_vec;
  vec_t progress_vec;
  vec_t pin_hit_vec;      // the pins offer a B of the slot
  vec_t pin_b_vec;        // a B of the slot is taken from the pins into the skid buffer
  vec_t waiting_vec;      // a B of the slot is at the pins or in the skid buffer
  logic [1:0] queued_q[Slots];
  vec_t counting_vec;
  vec_t hs_phase;
  vec_t expire_vec;
  vec_t release_vec;
  vec_t err_first_vec;
  vec_t cut_first_vec;
  vec_t port_done_d;
  vec_t cache_done_d;
  vec_t w_cache_done_d;
  vec_t w_port_done_d;
  vec_t rpt_tmo_d;
  vec_t rpt_oth_d;
  vec_t tmo_pick;
  vec_t oth_pick;
  vec_t late_vec;
  logic [1:0] fwd_resp;

  assign fwd_resp = slv_rsp_o.b.resp;

  always_comb begin
    for (int unsigned i = 0; i < Slots; i++) begin
      fwd_hs_vec[i] = slv_b_hs && (bsel == BSEL_PORT) && hit_vec[i];
      synth_hs_vec[i] = slv_b_hs && (bsel == BSEL_SYNTH) && (synth_slot == slot_t'(i));
      drop_hs_vec[i] = drop_b && hit_vec[i];
      pin_aw_vec[i] = pin_aw_hs && (aw_out.slot == slot_t'(i));
      // Progress is counted at the pins (AW, W and B as they are taken there) and at the
      // cache's W beats, so the limits count from the pins whatever the skid buffers hold.
      pin_hit_vec[i] = mst_rsp_i.b_valid && valid_q[i] && !port_done_q[i] && !noaddr_q[i] &&
                       (pid_q[i] == mst_rsp_i.b.id);
      pin_b_vec[i] = pin_hit_vec[i] && b_ready_pin;
      waiting_vec[i] = pin_hit_vec[i] || (queued_q[i] != 2'd0);
      progress_vec[i] = (w_cache_vec[i] && w_cache_pass) || w_pin_vec[i] || pin_aw_vec[i] ||
                        pin_b_vec[i] || synth_hs_vec[i];
      counting_vec[i] = valid_q[i] && !expired_q[i] && (!port_done_q[i] || !cache_done_q[i]);
      hs_phase[i] = (noaddr_q[i] && !absorbed_q[i]) || w_stall_vec[i];
      expire_vec[i] = counting_vec[i] && !waiting_vec[i] && !progress_vec[i] &&
                      (hs_phase[i] ? ((hs_limit_i != '0) && (cnt_q[i] >= hs_limit_i)) :
                                     ((rsp_limit_i != '0) && (cnt_q[i] >= rsp_limit_i)));
      // A write is released only while no W beat waits at the pins, so that no beat of it
      // can be left in the W skid buffer when its slot is reused.
      release_vec[i] = quar_vec[i] && !noaddr_q[i] && w_port_done_q[i] && !w_held &&
                       !waiting_vec[i] &&
                       id_release_i[pid_q[i]];
      err_first_vec[i] = fwd_hs_vec[i] && fwd_resp[1];
      cut_first_vec[i] = w_push_vec[i] && w_push_pad && orphan_q[i] && !expired_q[i] &&
                         !cut_q[i];
      late_vec[i] = drop_hs_vec[i] && expired_q[i];
      port_done_d[i] = port_done_q[i] || fwd_hs_vec[i] || drop_hs_vec[i] || release_vec[i];
      cache_done_d[i] = cache_done_q[i] || core_rst_i || fwd_hs_vec[i] || synth_hs_vec[i];
      w_cache_done_d[i] = w_cache_done_q[i] || core_rst_i ||
                          (w_cache_vec[i] && w_cache_last);
      w_port_done_d[i] = w_port_done_q[i] || (w_push_vec[i] && w_push_last);
      rpt_tmo_d[i] = expire_vec[i] || (rpt_tmo_q[i] && !(tmo_ack_i && tmo_pick[i]));
      rpt_oth_d[i] = err_first_vec[i] || cut_first_vec[i] ||
                     (rpt_oth_q[i] && !(oth_ack_i && oth_pick[i]));
    end
  end

  // An AW or a W beat that the port did not accept within its limit blocks its channel.
  assign iso_set_o = (expire_vec & hs_phase) != '0;
  assign late_o = (late_vec != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      for (int unsigned i = 0; i < Slots; i++) begin
        if (take_o && alloc_vec[i]) begin
          valid_q[i] <= 1'b1;
        end else if (port_done_d[i] && cache_done_d[i] && w_cache_done_d[i] &&
                     w_port_done_d[i] && !rpt_tmo_d[i] && !rpt_oth_d[i]) begin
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
      orphan_q <= '0;
      noaddr_q <= '0;
      absorbed_q <= '0;
      injected_q <= '0;
      w_cache_done_q <= '0;
      w_port_done_q <= '0;
      cut_q <= '0;
      rpt_tmo_q <= '0;
      rpt_oth_q <= '0;
      tmo_noaddr_q <= '0;
      tmo_wchan_q <= '0;
    end else begin
      for (int unsigned i = 0; i < Slots; i++) begin
        if (take_o && alloc_vec[i]) begin
          port_done_q[i] <= inj_drop;
          cache_done_q[i] <= 1'b0;
          expired_q[i] <= 1'b0;
          orphan_q[i] <= 1'b0;
          noaddr_q[i] <= 1'b1;
          absorbed_q[i] <= inj_drop;
          injected_q[i] <= (inj_mode_i != AXI_INJ_NONE);
          w_cache_done_q[i] <= 1'b0;
          w_port_done_q[i] <= inj_drop;
          cut_q[i] <= 1'b0;
          rpt_tmo_q[i] <= 1'b0;
          rpt_oth_q[i] <= 1'b0;
          tmo_noaddr_q[i] <= 1'b0;
          tmo_wchan_q[i] <= 1'b0;
        end else begin
          port_done_q[i] <= port_done_d[i];
          cache_done_q[i] <= cache_done_d[i];
          w_cache_done_q[i] <= w_cache_done_d[i];
          w_port_done_q[i] <= w_port_done_d[i];
          rpt_tmo_q[i] <= rpt_tmo_d[i];
          rpt_oth_q[i] <= rpt_oth_d[i];
          if (core_rst_i && valid_q[i]) begin
            orphan_q[i] <= 1'b1;
          end
          if (cut_first_vec[i]) begin
            cut_q[i] <= 1'b1;
          end
          if (expire_vec[i]) begin
            expired_q[i] <= 1'b1;
            tmo_noaddr_q[i] <= noaddr_q[i];
            tmo_wchan_q[i] <= w_stall_vec[i];
          end
          if (pin_aw_vec[i]) begin
            noaddr_q[i] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < Slots; i++) begin
      if (take_o && alloc_vec[i]) begin
        cid_q[i] <= slv_req_i.aw.id;
        pid_q[i] <= id_alloc_i;
        addr_q[i] <= slv_req_i.aw.addr;
        force_resp_q[i] <= (inj_mode_i == AXI_INJ_SLVERR) ? AXI_RESP_SLVERR :
                           (inj_mode_i == AXI_INJ_DECERR) ? AXI_RESP_DECERR : AXI_RESP_OKAY;
      end
      if (err_first_vec[i]) begin
        oth_syn_q[i] <= '0;
        oth_syn_q[i][1:0] <= fwd_resp;
        oth_syn_q[i][AxiSynInjected] <= (force_resp_q[i] != AXI_RESP_OKAY);
        oth_fatal_q[i] <= 1'b0;
      end else if (cut_first_vec[i]) begin
        oth_syn_q[i] <= '0;
        oth_syn_q[i][AxiSynBurst] <= 1'b1;
        oth_fatal_q[i] <= 1'b1;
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
        end else if (counting_vec[i] && !waiting_vec[i] && (cnt_q[i] != '1)) begin
          cnt_q[i] <= cnt_q[i] + TmoW'(1);
        end
      end
    end
  end

  // B of each slot held in the B skid buffer (at most its two entries).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < Slots; i++) begin
        queued_q[i] <= '0;
      end
    end else begin
      for (int unsigned i = 0; i < Slots; i++) begin
        if (take_o && alloc_vec[i]) begin
          queued_q[i] <= '0;
        end else begin
          queued_q[i] <= queued_q[i] + {1'b0, pin_b_vec[i]} - {1'b0, b_pop && hit_vec[i]};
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
      stray_id_q <= b_beat.id;
      stray_resp_q <= b_beat.resp;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Reports to the parent
  // ---------------------------------------------------------------------------------------------
  slot_t tmo_idx;
  slot_t oth_idx;

  assign tmo_pick = lowest(rpt_tmo_q);
  assign oth_pick = lowest(rpt_oth_q);
  assign ref_rpt_ack = oth_ack_i && (rpt_oth_q == '0) && ref_rpt;
  assign stray_pick = (rpt_oth_q == '0) && !ref_rpt && stray_q;
  assign tmo_idx = encode(tmo_pick);
  assign oth_idx = encode(oth_pick);
  assign tmo_valid_o = (rpt_tmo_q != '0);
  assign oth_valid_o = (rpt_oth_q != '0) || ref_rpt || stray_q;

  always_comb begin
    tmo_event_o = '0;
    tmo_event_o.uncorrected = 1'b1;
    tmo_event_o.src = ERR_SRC_AXI_TIMEOUT;
    tmo_event_o.addr = addr_q[tmo_idx];
    tmo_event_o.id = 4'(pid_q[tmo_idx]);
    tmo_event_o.syndrome[1:0] = AXI_RESP_SLVERR;
    tmo_event_o.syndrome[AxiSynInjected] = injected_q[tmo_idx];
    tmo_event_o.syndrome[AxiSynNoAddr] = tmo_noaddr_q[tmo_idx];
    tmo_event_o.syndrome[AxiSynWrite] = 1'b1;
    tmo_event_o.syndrome[AxiSynWChan] = tmo_wchan_q[tmo_idx];
  end

  always_comb begin
    oth_event_o = '0;
    oth_event_o.uncorrected = 1'b1;
    oth_event_o.src = ERR_SRC_AXI_WRITE;
    if (rpt_oth_q != '0) begin
      oth_event_o.fatal = oth_fatal_q[oth_idx];
      oth_event_o.addr = addr_q[oth_idx];
      oth_event_o.id = 4'(pid_q[oth_idx]);
      oth_event_o.syndrome = oth_syn_q[oth_idx];
    end else if (ref_rpt) begin
      oth_event_o.addr = ref_addr;
      oth_event_o.syndrome[1:0] = AXI_RESP_SLVERR;
      oth_event_o.syndrome[AxiSynNoAddr] = 1'b1;
    end else begin
      oth_event_o.id = 4'(stray_id_q);
      oth_event_o.syndrome[1:0] = stray_resp_q;
      oth_event_o.syndrome[AxiSynStray] = 1'b1;
    end
  end

`ifndef SYNTHESIS
  // verilog_format: off  (keeps the assertions laid out by hand)
  a_b_held : assert property (@(posedge clk_i) disable iff (!rst_ni || core_rst_i)
                              slv_rsp_o.b_valid && !slv_req_i.b_ready |=> core_rst_i ||
                              (slv_rsp_o.b_valid && $stable(slv_rsp_o.b)));
  // AW at the pins: held and stable until accepted, through core resets too (W: u_port_w).
  a_aw_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
                               mst_req_o.aw_valid && !mst_rsp_i.aw_ready |=>
                               mst_req_o.aw_valid && $stable(mst_req_o.aw));
  // The cache-side W order has a place for every slot and the refusal, the port-side one for
  // every slot.
  a_order_room : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                  (take_o || ref_take) |-> order_in_ready);
  a_port_order_room : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                       aw_push |-> port_order_ready);
  // Each order's head is a live slot that still owes beats on that side: the cache side holds
  // no orphaned slot (the core reset empties it), the port side no absorbed one.
  a_cw_head_open : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                    cw_head_valid && !cw_head_ref |-> valid_q[cw_head] &&
                                    !w_cache_done_q[cw_head] && !orphan_q[cw_head]);
  a_pw_head_open : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                    pw_head_valid |-> valid_q[pw_head] &&
                                    !w_port_done_q[pw_head] && !absorbed_q[pw_head]);
  // The refused write's B is offered only when due, and taken once (u_cache_w checks the rest).
  a_ref_b_due : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                 (bsel == BSEL_REF) |-> ref_b_valid);
  for (genvar gi = 0; gi < Slots; gi++) begin : g_id_once
    for (genvar gj = gi + 1; gj < Slots; gj++) begin : g_pair
      a_id_once : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                   !(valid_q[gi] && valid_q[gj] && (pid_q[gi] == pid_q[gj])));
    end
  end
  a_alloc_free : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                  take_o |-> !id_busy_o[id_alloc_i]);
  a_hit_onehot : assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(hit_vec));
  a_no_second_completion : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                            (cache_done_q & (fwd_hs_vec | synth_hs_vec)) == '0);
  a_iso_answers : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                   isolated_i && !core_rst_i && slv_req_i.aw_valid &&
                                   !ref_valid && (id_match == '0) && order_in_ready |->
                                   slv_rsp_o.aw_ready);
  for (genvar gi = 0; gi < Slots; gi++) begin : g_bounded
    a_bounded : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                 counting_vec[gi] && !waiting_vec[gi] && $stable(hs_limit_i) &&
                                 $stable(rsp_limit_i) && $stable(w_stall_vec[gi]) |->
                                 (hs_phase[gi] ? ((hs_limit_i == '0) || (cnt_q[gi] <= hs_limit_i)) :
                                  ((rsp_limit_i == '0) || (cnt_q[gi] <= rsp_limit_i))));
  end
  // verilog_format: on
`endif

endmodule
