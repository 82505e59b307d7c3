// ib_axi_timeout_rd: read half of an AXI master adapter (AR and R channels).
//
// One slot per outstanding read (Slots). A taken AR gets a free pin ID (id_alloc_i) and goes
// to the pins through a skid buffer; R beats come from the pins through a skid buffer and are
// mapped back to the cache's ID by their slot. A slot without progress for its limit expires
// (hs_limit_i while its AR is not accepted, else rsp_limit_i): its remaining beats go to the
// cache with SLVERR and RLAST, and its pin ID stays quarantined until the late burst (dropped)
// ends with RLAST or software releases it. A burst with RLAST early or late is completed to the
// cache with len + 1 beats, SLVERR. While isolated_i, or while every slot is quarantined, an AR
// is refused: answered at once with SLVERR beats. core_rst_i orphans every slot: its beats are
// dropped, its pin ID held until the burst ends or times out (doc/fault.rst, "AXI master
// adapters"). Latency: AR one cycle to the pins, R one cycle from the pins.
// Handshakes: AXI4 valid/ready on both sides; ARVALID, RREADY and every pin output from a
// flop. Reports: one pending timeout and one pending other-report bit per slot, a refusal and a
// stray report, offered to the parent with valid/ack.
module ib_axi_timeout_rd #(
  parameter ib_pkg::ib_cfg_t Cfg = ib_pkg::IbCfgFtl,
  parameter type             req_t = logic,
  parameter type             rsp_t = logic,
  parameter type             ax_t = logic,
  parameter type             r_t = logic,
  parameter int unsigned     Slots = Cfg.AxiMaxReads,
  localparam int unsigned    IdW = Cfg.AxiIdWidth,
  localparam int unsigned    Ids = 2 ** IdW,
  localparam int unsigned    TmoW = ib_fault_pkg::TmoBits
) (
  // ---------------------------------------------------------------- clock and reset
  input  logic                     clk_i,
  input  logic                     rst_ni,        // power-on reset
  input  logic                     core_rst_i,    // the cache is in reset (power-on flop)
  // ---------------------------------------------------------------- cache side (AR, R only)
  // The bundles carry all five channels; this half reads only the read channels.
  /* verilator lint_off UNUSEDSIGNAL */
  input  req_t                     slv_req_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output rsp_t                     slv_rsp_o,
  // ---------------------------------------------------------------- pin side (AR, R only)
  output req_t                     mst_req_o,
  /* verilator lint_off UNUSEDSIGNAL */
  input  rsp_t                     mst_rsp_i,
  /* verilator lint_on UNUSEDSIGNAL */
  // ---------------------------------------------------------------- pin IDs
  input  logic                     id_avail_i,    // id_alloc_i is free
  input  logic [IdW-1:0]           id_alloc_i,    // the pin ID of the next AR
  output logic [Ids-1:0]           id_busy_o,     // pin IDs held by a slot
  output logic [Ids-1:0]           id_quar_o,     // pin IDs quarantined
  input  logic [Ids-1:0]           id_release_i,  // software releases these quarantined IDs
  // ---------------------------------------------------------------- configuration, state
  input  logic [TmoW-1:0]          rsp_limit_i,   // cycles, 0 disables
  input  logic [TmoW-1:0]          hs_limit_i,    // cycles, 0 disables
  input  ib_fault_pkg::axi_inj_e   inj_mode_i,    // armed injection for the next AR
  output logic                     take_o,        // an AR was taken into a slot
  input  logic                     isolated_i,    // refuse every new AR
  output logic                     iso_set_o,     // an AR was not accepted within its limit
  output logic                     held_o,        // an AR is presented and not accepted
  output logic                     late_o,        // a late burst ended (dropped)
  // ---------------------------------------------------------------- reports
  output logic                     tmo_valid_o,   // a timeout report is pending
  output ib_if_pkg::ib_err_event_t tmo_event_o,
  input  logic                     tmo_ack_i,
  output logic                     oth_valid_o,   // an error, refusal or stray report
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
    $fatal(1, "ib_axi_timeout_rd: Slots must be 1 to %0d, is %0d", Ids / 2, Slots);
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
  vec_t             valid_q;       // slot holds a read
  vec_t             port_done_q;   // the port's burst ended (RLAST) or will never come
  vec_t             cache_done_q;  // the cache got its last beat, or was reset
  vec_t             expired_q;     // timed out: later beats are late
  vec_t             orphan_q;      // issued before a core reset: beats absorbed
  vec_t             synth_q;       // the unit owes the cache its remaining beats
  vec_t             noaddr_q;      // the port has not accepted the AR (a dropped one: never)
  vec_t             absorbed_q;    // missing-response injection: the AR never goes out
  vec_t             open_q;        // a beat without RLAST was given to the cache
  vec_t             err_seen_q;    // an error beat of this read was already reported
  vec_t             injected_q;    // an injection applies to this read
  vec_t             rpt_tmo_q;     // timeout report pending
  vec_t             rpt_oth_q;     // error or burst report pending
  vec_t             tmo_noaddr_q;  // expired while the port had not accepted the AR
  logic [IdW-1:0]   cid_q[Slots];  // the cache's ID
  logic [IdW-1:0]   pid_q[Slots];  // the pin ID
  logic [31:0]      addr_q[Slots];
  logic [8:0]       beats_q[Slots];       // beats still owed to the cache
  logic [1:0]       force_resp_q[Slots];  // 00: pass the port's RRESP, else force it
  logic [6:0]       oth_syn_q[Slots];     // syndrome of the pending other report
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
  // AR: allocation, refusal and the skid buffer to the pins
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    ax_t   ax;
    slot_t slot;
  } ar_out_t;

  logic    inj_drop;
  vec_t    free_vec;
  vec_t    alloc_vec;
  slot_t   alloc_slot;
  vec_t    id_match;
  logic    all_quar;
  logic    refuse;
  logic    ref_match;          // this AR is answered at once with SLVERR
  logic    ar_skid_ready;
  logic    ar_ready;
  logic    ar_hs;
  logic    ref_take;
  logic    ar_push;
  ar_out_t ar_in;
  ar_out_t ar_out;
  logic    ar_out_valid;
  logic    pin_ar_hs;
  logic    ref_valid_q;
  logic [IdW-1:0] ref_cid_q;     // the refusal register holds an AR

  assign inj_drop = (inj_mode_i == AXI_INJ_DROP);
  assign free_vec = ~valid_q;
  assign alloc_vec = lowest(free_vec);
  assign alloc_slot = encode(alloc_vec);
  assign all_quar = (quar_vec == '1);

  always_comb begin
    for (int unsigned i = 0; i < Slots; i++) begin
      id_match[i] = valid_q[i] && !orphan_q[i] && !cache_done_q[i] && (cid_q[i] == slv_req_i.ar.id);
    end
  end

  assign refuse = isolated_i || all_quar;
  // The refusal being answered holds its cache ID like a slot.
  assign ref_match = ref_valid_q && (ref_cid_q == slv_req_i.ar.id);
  // One read per cache ID at a time, so that the responses of one cache ID stay in order.
  always_comb begin
    ar_ready = 1'b0;
    if (!core_rst_i && (id_match == '0) && !ref_match) begin
      if (refuse) begin
        ar_ready = !ref_valid_q;
      end else begin
        ar_ready = (free_vec != '0) && id_avail_i && (inj_drop || ar_skid_ready);
      end
    end
  end

  assign ar_hs = slv_req_i.ar_valid && ar_ready;
  assign ref_take = ar_hs && refuse;
  assign take_o = ar_hs && !refuse;
  assign ar_push = take_o && !inj_drop;

  always_comb begin
    ar_in.ax = slv_req_i.ar;
    ar_in.ax.id = id_alloc_i;
    ar_in.slot = alloc_slot;
  end

  ib_skid_buffer #(
    .data_t(ar_out_t)
  ) u_ar_skid (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (ar_push),
    .in_ready_o (ar_skid_ready),
    .in_data_i  (ar_in),
    .out_valid_o(ar_out_valid),
    .out_ready_i(mst_rsp_i.ar_ready),
    .out_data_o (ar_out)
  );

  assign pin_ar_hs = ar_out_valid && mst_rsp_i.ar_ready;
  assign held_o = ar_out_valid;

  // ---------------------------------------------------------------------------------------------
  // R from the pins through a skid buffer: RREADY is the skid register's free flag
  // ---------------------------------------------------------------------------------------------
  logic r_valid;     // a registered beat from the pins
  r_t   r_beat;
  logic r_pop;
  logic r_ready_pin;

  ib_skid_buffer #(
    .data_t(r_t)
  ) u_r_skid (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (mst_rsp_i.r_valid),
    .in_ready_o (r_ready_pin),
    .in_data_i  (mst_rsp_i.r),
    .out_valid_o(r_valid),
    .out_ready_i(r_pop),
    .out_data_o (r_beat)
  );

  vec_t  hit_vec;        // slot waiting for this beat
  logic  hit;
  slot_t hit_slot;
  logic  stray_beat;
  logic  fwd_ok;         // the beat goes to the cache
  logic  drop_beat;      // the beat is taken and not passed on

  always_comb begin
    for (int unsigned i = 0; i < Slots; i++) begin
      hit_vec[i] = r_valid && valid_q[i] && !port_done_q[i] && !noaddr_q[i] &&
                   (pid_q[i] == r_beat.id);
    end
  end

  assign hit = (hit_vec != '0);
  assign hit_slot = encode(hit_vec);
  assign stray_beat = r_valid && !hit;
  assign fwd_ok = hit && !expired_q[hit_slot] && !orphan_q[hit_slot] &&
                  !cache_done_q[hit_slot] && !synth_q[hit_slot] && !core_rst_i;
  assign drop_beat = stray_beat ||
                     (hit && (expired_q[hit_slot] || orphan_q[hit_slot] ||
                              cache_done_q[hit_slot] || synth_q[hit_slot]));

  // ---------------------------------------------------------------------------------------------
  // R to the cache: completion beats of a slot, refusal beats, or the port's beat. The choice is
  // kept while an offered beat waits for RREADY, so the beat stays stable.
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    RSEL_NONE  = 2'd0,
    RSEL_PORT  = 2'd1,
    RSEL_SYNTH = 2'd2,
    RSEL_REF   = 2'd3
  } rsel_e;

  rsel_e          rsel_q;         // choice offered last cycle and not taken
  slot_t          rsel_slot_q;
  rsel_e          rsel;
  slot_t          synth_slot;
  vec_t           synth_cand;
  vec_t           synth_elig;
  logic           ref_open_q;     // a refusal beat without RLAST was given
  logic           ref_elig;
  logic [31:0]    ref_addr_q;
  logic [8:0]     ref_beats_q;
  logic           slv_r_hs;

  always_comb begin
    synth_cand = valid_q & synth_q & ~cache_done_q & ~orphan_q;
    // Never interleave completion beats into another open burst.
    if (open_q != '0) begin
      synth_elig = synth_cand & open_q;
    end else if (ref_open_q) begin
      synth_elig = '0;
    end else begin
      synth_elig = synth_cand;
    end
    ref_elig = ref_valid_q && (open_q == '0);
  end

  always_comb begin
    rsel = RSEL_NONE;
    synth_slot = encode(lowest(synth_elig));
    if (core_rst_i) begin
      rsel = RSEL_NONE;
    end else if (rsel_q == RSEL_SYNTH) begin
      rsel = RSEL_SYNTH;
      synth_slot = rsel_slot_q;
    end else if (rsel_q != RSEL_NONE) begin
      rsel = rsel_q;
    end else if (synth_elig != '0) begin
      rsel = RSEL_SYNTH;
    end else if (ref_elig) begin
      rsel = RSEL_REF;
    end else if (fwd_ok) begin
      rsel = RSEL_PORT;
    end
  end

  assign slv_r_hs = (rsel != RSEL_NONE) && slv_req_i.r_ready;
  assign r_pop = drop_beat || ((rsel == RSEL_PORT) && slv_req_i.r_ready);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsel_q <= RSEL_NONE;
    end else begin
      rsel_q <= slv_r_hs ? RSEL_NONE : rsel;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsel == RSEL_SYNTH) begin
      rsel_slot_q <= synth_slot;
    end
  end

  // The cache sees exactly len + 1 beats, RLAST on the last, whatever the port sends.
  logic port_len_err;  // the port's RLAST disagrees with the beats still owed

  assign port_len_err = r_beat.last != (beats_q[hit_slot] == 9'd1);

  always_comb begin
    slv_rsp_o = '0;
    slv_rsp_o.ar_ready = ar_ready;
    slv_rsp_o.r_valid = (rsel != RSEL_NONE);
    unique case (rsel)
      RSEL_SYNTH: begin
        slv_rsp_o.r.id = cid_q[synth_slot];
        slv_rsp_o.r.resp = AXI_RESP_SLVERR;
        slv_rsp_o.r.last = (beats_q[synth_slot] == 9'd1);
      end
      RSEL_REF: begin
        slv_rsp_o.r.id = ref_cid_q;
        slv_rsp_o.r.resp = AXI_RESP_SLVERR;
        slv_rsp_o.r.last = (ref_beats_q == 9'd1);
      end
      RSEL_PORT: begin
        slv_rsp_o.r = r_beat;
        slv_rsp_o.r.id = cid_q[hit_slot];
        slv_rsp_o.r.last = (beats_q[hit_slot] == 9'd1);
        if (force_resp_q[hit_slot] != AXI_RESP_OKAY) begin
          slv_rsp_o.r.resp = force_resp_q[hit_slot];
        end else if (port_len_err && !r_beat.resp[1]) begin
          slv_rsp_o.r.resp = AXI_RESP_SLVERR;
        end
      end
      default: ;
    endcase
  end

  always_comb begin
    mst_req_o.aw = '0;
    mst_req_o.aw_valid = 1'b0;
    mst_req_o.w = '0;
    mst_req_o.w_valid = 1'b0;
    mst_req_o.b_ready = 1'b0;
    mst_req_o.ar_valid = ar_out_valid;
    mst_req_o.ar = ar_out.ax;
    mst_req_o.r_ready = r_ready_pin;
  end

  // ---------------------------------------------------------------------------------------------
  // Refusal register: an AR answered at once with len + 1 SLVERR beats
  // ---------------------------------------------------------------------------------------------
  logic ref_hs;
  logic ref_rpt_q;      // refusal report pending
  logic ref_rpt_ack;

  assign ref_hs = slv_r_hs && (rsel == RSEL_REF);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_valid_q <= 1'b0;
      ref_open_q <= 1'b0;
    end else if (core_rst_i) begin
      ref_valid_q <= 1'b0;
      ref_open_q <= 1'b0;
    end else if (ref_take) begin
      ref_valid_q <= 1'b1;
      ref_open_q <= 1'b0;
    end else if (ref_hs) begin
      ref_valid_q <= !slv_rsp_o.r.last;
      ref_open_q <= !slv_rsp_o.r.last;
    end
  end

  // The report is kept until sent; a refusal while one is pending is not reported again.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_rpt_q <= 1'b0;
    end else if (ref_take && !ref_rpt_q) begin
      ref_rpt_q <= 1'b1;
    end else if (ref_rpt_ack) begin
      ref_rpt_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ref_take) begin
      ref_cid_q <= slv_req_i.ar.id;
      ref_beats_q <= {1'b0, slv_req_i.ar.len} + 9'd1;
    end else if (ref_hs) begin
      ref_beats_q <= ref_beats_q - 9'd1;
    end
    if (ref_take && !ref_rpt_q) begin
      ref_addr_q <= slv_req_i.ar.addr;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Per-slot next state
  // ---------------------------------------------------------------------------------------------
  vec_t fwd_hs_vec;       // the port's beat of the slot was taken by the cache
  vec_t synth_hs_vec;     // a completion beat of the slot was taken by the cache
  vec_t drop_vec;         // a beat of the slot was taken from the port and dropped
  vec_t pin_ar_vec;       // the slot's AR was accepted at the pins
  vec_t progress_vec;
  vec_t pin_hit_vec;      // the pins offer a beat of the slot
  vec_t pin_r_vec;        // a beat of the slot is taken from the pins into the skid buffer
  vec_t waiting_vec;      // a beat of the slot is at the pins or in the skid buffer
  logic [1:0] queued_q[Slots];  // beats of the slot in the R skid buffer
  vec_t expire_vec;
  vec_t counting_vec;
  vec_t release_vec;      // software releases the quarantined slot
  vec_t hs_phase;         // the slot waits for a handshake of its own (its AR)
  logic [1:0] fwd_resp;   // RRESP given to the cache for the port's beat

  assign fwd_resp = slv_rsp_o.r.resp;

  always_comb begin
    for (int unsigned i = 0; i < Slots; i++) begin
      fwd_hs_vec[i] = slv_r_hs && (rsel == RSEL_PORT) && hit_vec[i];
      synth_hs_vec[i] = slv_r_hs && (rsel == RSEL_SYNTH) && (synth_slot == slot_t'(i));
      drop_vec[i] = drop_beat && hit_vec[i];
      pin_ar_vec[i] = pin_ar_hs && (ar_out.slot == slot_t'(i));
      // Progress is counted at the pins: the AR and each R beat as they are taken there, so
      // the limits count from the pins whatever the skid buffers hold; completion beats to
      // the cache count too.
      pin_hit_vec[i] = mst_rsp_i.r_valid && valid_q[i] && !port_done_q[i] && !noaddr_q[i] &&
                       (pid_q[i] == mst_rsp_i.r.id);
      pin_r_vec[i] = pin_hit_vec[i] && r_ready_pin;
      waiting_vec[i] = pin_hit_vec[i] || (queued_q[i] != 2'd0);
      progress_vec[i] = pin_r_vec[i] || pin_ar_vec[i] || synth_hs_vec[i];
      // Timed while the port owes the burst or the cache its beats; not once expired.
      counting_vec[i] = valid_q[i] && !expired_q[i] && (!port_done_q[i] || !cache_done_q[i]);
      hs_phase[i] = noaddr_q[i] && !absorbed_q[i];
      expire_vec[i] = counting_vec[i] && !waiting_vec[i] && !progress_vec[i] &&
                      (hs_phase[i] ? ((hs_limit_i != '0) && (cnt_q[i] >= hs_limit_i)) :
                                     ((rsp_limit_i != '0) && (cnt_q[i] >= rsp_limit_i)));
      release_vec[i] = quar_vec[i] && !noaddr_q[i] && !waiting_vec[i] && id_release_i[pid_q[i]];
    end
  end

  // An AR that the port did not accept within its limit blocks the AR channel: isolate.
  assign iso_set_o = (expire_vec & hs_phase) != '0;

  vec_t port_done_d;
  vec_t cache_done_d;
  vec_t synth_d;
  vec_t rpt_tmo_d;
  vec_t rpt_oth_d;
  vec_t err_first_vec;    // first error beat of the read, given to the cache now
  vec_t len_err_vec;      // the port's burst was short or long
  vec_t tmo_pick;
  vec_t oth_pick;
  vec_t late_vec;

  always_comb begin
    for (int unsigned i = 0; i < Slots; i++) begin
      err_first_vec[i] = fwd_hs_vec[i] && fwd_resp[1] && !err_seen_q[i];
      len_err_vec[i] = fwd_hs_vec[i] && port_len_err;
      late_vec[i] = drop_vec[i] && r_beat.last && expired_q[i];
      port_done_d[i] = port_done_q[i] || ((fwd_hs_vec[i] || drop_vec[i]) && r_beat.last) ||
                       release_vec[i];
      cache_done_d[i] = cache_done_q[i] || core_rst_i ||
                        ((fwd_hs_vec[i] || synth_hs_vec[i]) && slv_rsp_o.r.last);
      // A short burst or an expiry: the unit completes the burst toward the cache.
      synth_d[i] = synth_q[i] || expire_vec[i] ||
                   (fwd_hs_vec[i] && r_beat.last && !slv_rsp_o.r.last);
      rpt_tmo_d[i] = expire_vec[i] || (rpt_tmo_q[i] && !(tmo_ack_i && tmo_pick[i]));
      rpt_oth_d[i] = err_first_vec[i] || len_err_vec[i] ||
                     (rpt_oth_q[i] && !(oth_ack_i && oth_pick[i]));
    end
  end

  assign late_o = (late_vec != '0);

  // Allocation and release: a slot is free again once both sides are done and its reports
  // have been sent.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      for (int unsigned i = 0; i < Slots; i++) begin
        if (take_o && alloc_vec[i]) begin
          valid_q[i] <= 1'b1;
        end else if (port_done_d[i] && cache_done_d[i] && !rpt_tmo_d[i] && !rpt_oth_d[i]) begin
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
      synth_q <= '0;
      noaddr_q <= '0;
      absorbed_q <= '0;
      open_q <= '0;
      err_seen_q <= '0;
      injected_q <= '0;
      tmo_noaddr_q <= '0;
      rpt_tmo_q <= '0;
      rpt_oth_q <= '0;
    end else begin
      for (int unsigned i = 0; i < Slots; i++) begin
        if (take_o && alloc_vec[i]) begin
          port_done_q[i] <= inj_drop;
          cache_done_q[i] <= 1'b0;
          expired_q[i] <= 1'b0;
          orphan_q[i] <= 1'b0;
          synth_q[i] <= 1'b0;
          noaddr_q[i] <= 1'b1;
          absorbed_q[i] <= inj_drop;
          open_q[i] <= 1'b0;
          err_seen_q[i] <= 1'b0;
          injected_q[i] <= (inj_mode_i != AXI_INJ_NONE);
          tmo_noaddr_q[i] <= 1'b0;
          rpt_tmo_q[i] <= 1'b0;
          rpt_oth_q[i] <= 1'b0;
        end else begin
          port_done_q[i] <= port_done_d[i];
          cache_done_q[i] <= cache_done_d[i];
          synth_q[i] <= synth_d[i];
          rpt_tmo_q[i] <= rpt_tmo_d[i];
          rpt_oth_q[i] <= rpt_oth_d[i];
          if (core_rst_i && valid_q[i]) begin
            orphan_q[i] <= 1'b1;
          end
          if (core_rst_i) begin
            open_q[i] <= 1'b0;
          end else if (fwd_hs_vec[i] || synth_hs_vec[i]) begin
            open_q[i] <= !slv_rsp_o.r.last;
          end
          if (expire_vec[i]) begin
            expired_q[i] <= 1'b1;
            tmo_noaddr_q[i] <= noaddr_q[i];
          end
          if (pin_ar_vec[i]) begin
            noaddr_q[i] <= 1'b0;
          end
          if (err_first_vec[i]) begin
            err_seen_q[i] <= 1'b1;
          end
        end
      end
    end
  end

  // Slot payload: captured at allocation; the report's syndrome with its event.
  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < Slots; i++) begin
      if (take_o && alloc_vec[i]) begin
        cid_q[i] <= slv_req_i.ar.id;
        pid_q[i] <= id_alloc_i;
        addr_q[i] <= slv_req_i.ar.addr;
        force_resp_q[i] <= (inj_mode_i == AXI_INJ_SLVERR) ? AXI_RESP_SLVERR :
                           (inj_mode_i == AXI_INJ_DECERR) ? AXI_RESP_DECERR : AXI_RESP_OKAY;
      end
      if (err_first_vec[i] || len_err_vec[i]) begin
        oth_syn_q[i] <= '0;
        oth_syn_q[i][1:0] <= fwd_resp;
        oth_syn_q[i][AxiSynInjected] <= (force_resp_q[i] != AXI_RESP_OKAY);
        oth_syn_q[i][AxiSynBurst] <= port_len_err;
      end
    end
  end

  // Beats still owed to the cache.
  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < Slots; i++) begin
      if (take_o && alloc_vec[i]) begin
        beats_q[i] <= {1'b0, slv_req_i.ar.len} + 9'd1;
      end else if (fwd_hs_vec[i] || synth_hs_vec[i]) begin
        beats_q[i] <= beats_q[i] - 9'd1;
      end
    end
  end

  // Counters: 1 in the cycle after the allocation or a progress, held while a beat of the slot
  // is at the pins or in the R skid buffer, saturating.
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

  // Beats of each slot held in the R skid buffer (at most its two entries).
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
          queued_q[i] <= queued_q[i] + {1'b0, pin_r_vec[i]} - {1'b0, r_pop && hit_vec[i]};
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

  assign stray_load = stray_beat && (!stray_q || (oth_ack_i && stray_pick));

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
      stray_id_q <= r_beat.id;
      stray_resp_q <= r_beat.resp;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Reports to the parent: other reports in the order slots, refusal, stray
  // ---------------------------------------------------------------------------------------------
  slot_t tmo_idx;
  slot_t oth_idx;

  assign tmo_pick = lowest(rpt_tmo_q);
  assign oth_pick = lowest(rpt_oth_q);
  assign ref_rpt_ack = oth_ack_i && (rpt_oth_q == '0) && ref_rpt_q;
  assign stray_pick = (rpt_oth_q == '0) && !ref_rpt_q && stray_q;
  assign tmo_idx = encode(tmo_pick);
  assign oth_idx = encode(oth_pick);
  assign tmo_valid_o = (rpt_tmo_q != '0);
  assign oth_valid_o = (rpt_oth_q != '0) || ref_rpt_q || stray_q;

  always_comb begin
    tmo_event_o = '0;
    tmo_event_o.uncorrected = 1'b1;
    tmo_event_o.src = ERR_SRC_AXI_TIMEOUT;
    tmo_event_o.addr = addr_q[tmo_idx];
    tmo_event_o.id = 4'(pid_q[tmo_idx]);
    tmo_event_o.syndrome[1:0] = AXI_RESP_SLVERR;
    tmo_event_o.syndrome[AxiSynInjected] = injected_q[tmo_idx];
    tmo_event_o.syndrome[AxiSynNoAddr] = tmo_noaddr_q[tmo_idx];
  end

  always_comb begin
    oth_event_o = '0;
    oth_event_o.uncorrected = 1'b1;
    oth_event_o.src = ERR_SRC_AXI_READ;
    if (rpt_oth_q != '0) begin
      oth_event_o.addr = addr_q[oth_idx];
      oth_event_o.id = 4'(pid_q[oth_idx]);
      oth_event_o.syndrome = oth_syn_q[oth_idx];
    end else if (ref_rpt_q) begin
      oth_event_o.addr = ref_addr_q;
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
  // R to the cache: held and stable until taken (outside the core reset).
  a_r_held : assert property (@(posedge clk_i) disable iff (!rst_ni || core_rst_i)
                              slv_rsp_o.r_valid && !slv_req_i.r_ready |=> core_rst_i ||
                              (slv_rsp_o.r_valid && $stable(slv_rsp_o.r)));
  // AR to the pins: held and stable until accepted, through core resets too.
  a_ar_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
                               mst_req_o.ar_valid && !mst_rsp_i.ar_ready |=>
                               mst_req_o.ar_valid && $stable(mst_req_o.ar));
  // Every pin ID is held by at most one slot.
  for (genvar gi = 0; gi < Slots; gi++) begin : g_id_once
    for (genvar gj = gi + 1; gj < Slots; gj++) begin : g_pair
      a_id_once : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                   !(valid_q[gi] && valid_q[gj] && (pid_q[gi] == pid_q[gj])));
    end
  end
  // A new AR never gets a pin ID that a slot holds.
  a_alloc_free : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                  take_o |-> !id_busy_o[id_alloc_i]);
  a_hit_onehot : assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(hit_vec));
  // A slot is never completed twice toward the cache.
  a_no_second_completion : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                            (cache_done_q & (fwd_hs_vec | synth_hs_vec)) == '0);
  // An isolated port answers every AR: it is taken at once unless a refusal is still answered
  // or the cache ID is busy.
  a_iso_answers : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                   isolated_i && !core_rst_i && slv_req_i.ar_valid &&
                                   !ref_valid_q && (id_match == '0) |-> slv_rsp_o.ar_ready);
  // Every slot makes progress or expires within its limit (limits held for two cycles).
  for (genvar gi = 0; gi < Slots; gi++) begin : g_bounded
    a_bounded : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                 counting_vec[gi] && !waiting_vec[gi] && $stable(hs_limit_i) &&
                                 $stable(rsp_limit_i) |->
                                 (hs_phase[gi] ? ((hs_limit_i == '0) || (cnt_q[gi] <= hs_limit_i)) :
                                  ((rsp_limit_i == '0) || (cnt_q[gi] <= rsp_limit_i))));
  end
  // verilog_format: on
`endif

endmodule
