// ib_axi_timeout_rd: read half of an AXI timeout unit (AR and R channels).
//
// Holds one slot per outstanding read (Slots, one read per ID). A taken AR waits in a register
// until the port accepts it (one cycle of latency). A slot without progress for limit_i cycles
// expires: its remaining beats go to the cache with SLVERR and RLAST, and the slot stays
// quarantined until the port's late burst (dropped) ends with RLAST (doc/fault.rst, "AXI
// timeout unit"). A beat offered by the port in the cycle the limit is reached wins.
// Latency: AR one cycle; R beats pass combinationally. Handshakes: AXI4 valid/ready; an R
// beat offered to the cache is held stable until taken. Reports: one pending timeout and one
// pending error bit per slot, and one stray-response report, offered to the parent with
// valid/ack.
module ib_axi_timeout_rd #(
  parameter ib_pkg::ib_cfg_t Cfg = ib_pkg::IbCfgFtl,
  parameter type             req_t = logic,
  parameter type             rsp_t = logic,
  parameter type             ax_t = logic,
  parameter int unsigned     Slots = Cfg.AxiMaxReads,
  localparam int unsigned    IdW = Cfg.AxiIdWidth,
  localparam int unsigned    TmoW = ib_fault_pkg::TmoBits
) (
  // ---------------------------------------------------------------- clock and reset
  input  logic                     clk_i,
  input  logic                     rst_ni,
  // ---------------------------------------------------------------- cache side (AR, R only)
  // The bundles carry all five channels; this half reads only the read channels.
  /* verilator lint_off UNUSEDSIGNAL */
  input  req_t                     slv_req_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output rsp_t                     slv_rsp_o,
  // ---------------------------------------------------------------- port side (AR, R only)
  output req_t                     mst_req_o,
  /* verilator lint_off UNUSEDSIGNAL */
  input  rsp_t                     mst_rsp_i,
  /* verilator lint_on UNUSEDSIGNAL */
  // ---------------------------------------------------------------- configuration
  input  logic [TmoW-1:0]          limit_i,       // cycles, 0 disables
  input  ib_fault_pkg::axi_inj_e   inj_mode_i,    // armed injection for the next AR
  output logic                     take_o,        // an AR was taken from the cache
  // ---------------------------------------------------------------- reports
  output logic                     tmo_valid_o,   // a timeout report is pending
  output ib_if_pkg::ib_err_event_t tmo_event_o,
  input  logic                     tmo_ack_i,
  output logic                     oth_valid_o,   // an error or stray report is pending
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
    $fatal(1, "ib_axi_timeout_rd: ib_cfg_t.AxiMaxReads must be at least 1, is %0d", Slots);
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
  vec_t             cache_done_q;  // the cache got its last beat
  vec_t             expired_q;     // timed out
  vec_t             noaddr_q;      // the port has not accepted the AR (a dropped one: never)
  vec_t             open_q;        // a beat without RLAST was given to the cache
  vec_t             err_seen_q;    // an error beat of this read was already reported
  vec_t             injected_q;    // an injection applies to this read
  vec_t             rpt_tmo_q;     // timeout report pending
  vec_t             rpt_err_q;     // error report pending
  vec_t             tmo_noaddr_q;  // expired while the port had not accepted the AR
  logic [IdW-1:0]   id_q[Slots];
  logic [31:0]      addr_q[Slots];
  logic [8:0]       beats_q[Slots];    // beats still owed to the cache
  logic [1:0]       force_resp_q[Slots];  // 00: pass the port's RRESP, else force it
  logic [1:0]       err_resp_q[Slots];
  logic [TmoW-1:0]  cnt_q[Slots];

  // ---------------------------------------------------------------------------------------------
  // AR: allocation and the address register
  // ---------------------------------------------------------------------------------------------
  logic  ar_q_valid;
  ax_t   ar_q;
  slot_t ar_q_slot;
  logic  inj_drop;
  vec_t  free_vec;
  vec_t  alloc_vec;
  vec_t  id_match;
  logic  can_alloc;
  logic  ar_ready;
  logic  port_ar_hs;

  assign inj_drop = (inj_mode_i == AXI_INJ_DROP);
  assign free_vec = ~valid_q;
  assign alloc_vec = lowest(free_vec);

  always_comb begin
    for (int unsigned i = 0; i < Slots; i++) begin
      id_match[i] = valid_q[i] && (id_q[i] == slv_req_i.ar.id);
    end
  end

  assign port_ar_hs = ar_q_valid && mst_rsp_i.ar_ready;
  assign can_alloc = (free_vec != '0) && (id_match == '0);
  assign ar_ready = can_alloc && (inj_drop || !ar_q_valid || mst_rsp_i.ar_ready);
  assign take_o = slv_req_i.ar_valid && ar_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_q_valid <= 1'b0;
    end else if (take_o && !inj_drop) begin
      ar_q_valid <= 1'b1;
    end else if (port_ar_hs) begin
      ar_q_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_o && !inj_drop) begin
      ar_q <= slv_req_i.ar;
      ar_q_slot <= encode(alloc_vec);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // R from the port: which slot it belongs to
  // ---------------------------------------------------------------------------------------------
  vec_t  hit_vec;        // slot waiting for this beat
  logic  hit;
  slot_t hit_slot;
  logic  drop_beat;      // the beat is taken from the port and not passed on
  logic  stray_beat;

  always_comb begin
    for (int unsigned i = 0; i < Slots; i++) begin
      hit_vec[i] = mst_rsp_i.r_valid && valid_q[i] && !port_done_q[i] && !noaddr_q[i] &&
                   (id_q[i] == mst_rsp_i.r.id);
    end
  end

  assign hit = (hit_vec != '0);
  assign hit_slot = encode(hit_vec);
  assign stray_beat = mst_rsp_i.r_valid && !hit;
  assign drop_beat = stray_beat || (hit && expired_q[hit_slot]);

  // ---------------------------------------------------------------------------------------------
  // R to the cache: completion beats of an expired slot, or the port's beat. The choice is kept
  // while an offered beat waits for RREADY, so the beat stays stable.
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    RSEL_NONE  = 2'd0,
    RSEL_PORT  = 2'd1,
    RSEL_SYNTH = 2'd2
  } rsel_e;

  rsel_e rsel_q;          // choice offered last cycle and not taken
  slot_t rsel_slot_q;
  rsel_e rsel;
  slot_t synth_slot;
  vec_t  synth_cand;
  vec_t  synth_elig;
  logic  fwd_ok;          // the port's beat belongs to a live slot
  logic  slv_r_hs;

  assign fwd_ok = hit && !expired_q[hit_slot];

  always_comb begin
    synth_cand = valid_q & expired_q & ~cache_done_q;
    // Never interleave completion beats into another open burst.
    synth_elig = (open_q != '0) ? (synth_cand & open_q) : synth_cand;
  end

  always_comb begin
    rsel = RSEL_NONE;
    synth_slot = encode(lowest(synth_elig));
    if (rsel_q == RSEL_SYNTH) begin
      rsel = RSEL_SYNTH;
      synth_slot = rsel_slot_q;
    end else if (rsel_q == RSEL_PORT) begin
      rsel = RSEL_PORT;
    end else if (synth_elig != '0) begin
      rsel = RSEL_SYNTH;
    end else if (fwd_ok) begin
      rsel = RSEL_PORT;
    end
  end

  assign slv_r_hs = (rsel != RSEL_NONE) && slv_req_i.r_ready;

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

  always_comb begin
    slv_rsp_o = '0;
    slv_rsp_o.ar_ready = ar_ready;
    slv_rsp_o.r_valid = (rsel != RSEL_NONE);
    if (rsel == RSEL_SYNTH) begin
      slv_rsp_o.r.id = id_q[synth_slot];
      slv_rsp_o.r.data = '0;
      slv_rsp_o.r.resp = AXI_RESP_SLVERR;
      slv_rsp_o.r.last = (beats_q[synth_slot] == 9'd1);
    end else if (rsel == RSEL_PORT) begin
      slv_rsp_o.r = mst_rsp_i.r;
      if (force_resp_q[hit_slot] != AXI_RESP_OKAY) begin
        slv_rsp_o.r.resp = force_resp_q[hit_slot];
      end
    end
  end

  always_comb begin
    mst_req_o = '0;
    mst_req_o.ar_valid = ar_q_valid;
    mst_req_o.ar = ar_q_valid ? ar_q : '0;
    mst_req_o.r_ready = drop_beat || ((rsel == RSEL_PORT) && slv_req_i.r_ready);
  end

  // ---------------------------------------------------------------------------------------------
  // Per-slot next state
  // ---------------------------------------------------------------------------------------------
  vec_t fwd_hs_vec;       // the port's beat of the slot was taken by the cache
  vec_t synth_hs_vec;     // a completion beat of the slot was taken by the cache
  vec_t drop_last_vec;    // the late burst of an expired slot ended
  vec_t progress_vec;
  vec_t expire_vec;
  vec_t counting_vec;
  logic [1:0] fwd_resp;   // RRESP given to the cache for the port's beat

  assign fwd_resp = slv_rsp_o.r.resp;

  always_comb begin
    for (int unsigned i = 0; i < Slots; i++) begin
      fwd_hs_vec[i] = slv_r_hs && (rsel == RSEL_PORT) && hit_vec[i];
      synth_hs_vec[i] = slv_r_hs && (rsel == RSEL_SYNTH) && (synth_slot == slot_t'(i));
      drop_last_vec[i] = hit_vec[i] && expired_q[i] && mst_rsp_i.r.last;
      progress_vec[i] = fwd_hs_vec[i] || (port_ar_hs && (ar_q_slot == slot_t'(i)));
      counting_vec[i] = valid_q[i] && !expired_q[i] && !cache_done_q[i];
      expire_vec[i] = counting_vec[i] && !hit_vec[i] && (limit_i != '0) &&
                      (cnt_q[i] >= limit_i);
    end
  end

  // Next state of the flags (before allocation, which overrides them).
  vec_t port_done_d;
  vec_t cache_done_d;
  vec_t rpt_tmo_d;
  vec_t rpt_err_d;
  vec_t err_first_vec;    // first error beat of the read, given to the cache now
  vec_t tmo_pick;
  vec_t err_pick;

  always_comb begin
    for (int unsigned i = 0; i < Slots; i++) begin
      err_first_vec[i] = fwd_hs_vec[i] && fwd_resp[1] && !err_seen_q[i];
      port_done_d[i] = port_done_q[i] ||
                       ((fwd_hs_vec[i] || drop_last_vec[i]) && mst_rsp_i.r.last);
      cache_done_d[i] = cache_done_q[i] || (fwd_hs_vec[i] && mst_rsp_i.r.last) ||
                        (synth_hs_vec[i] && slv_rsp_o.r.last);
      rpt_tmo_d[i] = expire_vec[i] || (rpt_tmo_q[i] && !(tmo_ack_i && tmo_pick[i]));
      rpt_err_d[i] = err_first_vec[i] || (rpt_err_q[i] && !(oth_ack_i && err_pick[i]));
    end
  end

  // Allocation and release: a slot is free again once both sides are done and its reports
  // have been sent.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      for (int unsigned i = 0; i < Slots; i++) begin
        if (take_o && alloc_vec[i]) begin
          valid_q[i] <= 1'b1;
        end else if (port_done_d[i] && cache_done_d[i] && !rpt_tmo_d[i] && !rpt_err_d[i]) begin
          valid_q[i] <= 1'b0;
        end
      end
    end
  end

  // Completion flags, expiry and the open-burst flag.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_done_q <= '0;
      cache_done_q <= '0;
      expired_q <= '0;
      noaddr_q <= '0;
      open_q <= '0;
      err_seen_q <= '0;
      injected_q <= '0;
      tmo_noaddr_q <= '0;
      rpt_tmo_q <= '0;
      rpt_err_q <= '0;
    end else begin
      for (int unsigned i = 0; i < Slots; i++) begin
        if (take_o && alloc_vec[i]) begin
          port_done_q[i] <= inj_drop;
          cache_done_q[i] <= 1'b0;
          expired_q[i] <= 1'b0;
          noaddr_q[i] <= 1'b1;
          open_q[i] <= 1'b0;
          err_seen_q[i] <= 1'b0;
          injected_q[i] <= (inj_mode_i != AXI_INJ_NONE);
          tmo_noaddr_q[i] <= 1'b0;
          rpt_tmo_q[i] <= 1'b0;
          rpt_err_q[i] <= 1'b0;
        end else begin
          port_done_q[i] <= port_done_d[i];
          cache_done_q[i] <= cache_done_d[i];
          rpt_tmo_q[i] <= rpt_tmo_d[i];
          rpt_err_q[i] <= rpt_err_d[i];
          if (fwd_hs_vec[i]) begin
            open_q[i] <= !mst_rsp_i.r.last;
          end else if (synth_hs_vec[i]) begin
            open_q[i] <= !slv_rsp_o.r.last;
          end
          if (expire_vec[i]) begin
            expired_q[i] <= 1'b1;
            tmo_noaddr_q[i] <= noaddr_q[i];
          end
          if (port_ar_hs && (ar_q_slot == slot_t'(i))) begin
            noaddr_q[i] <= 1'b0;
          end
          if (err_first_vec[i]) begin
            err_seen_q[i] <= 1'b1;
          end
        end
      end
    end
  end

  // Slot payload: captured at allocation; the error response at the first error beat.
  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < Slots; i++) begin
      if (take_o && alloc_vec[i]) begin
        id_q[i] <= slv_req_i.ar.id;
        addr_q[i] <= slv_req_i.ar.addr;
        force_resp_q[i] <= (inj_mode_i == AXI_INJ_SLVERR) ? AXI_RESP_SLVERR :
                           (inj_mode_i == AXI_INJ_DECERR) ? AXI_RESP_DECERR : AXI_RESP_OKAY;
      end
      if (err_first_vec[i]) begin
        err_resp_q[i] <= fwd_resp;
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

  // Counters: 1 in the cycle after the allocation or a progress, held while the port offers a
  // beat of the slot, saturating.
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stray_q <= 1'b0;
    end else if (stray_beat && (!stray_q || (oth_ack_i && stray_pick))) begin
      stray_q <= 1'b1;
    end else if (oth_ack_i && stray_pick) begin
      stray_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stray_beat && (!stray_q || (oth_ack_i && stray_pick))) begin
      stray_id_q <= mst_rsp_i.r.id;
      stray_resp_q <= mst_rsp_i.r.resp;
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
    oth_event_o.src = ERR_SRC_AXI_READ;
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
  // R to the cache: held and stable until taken.
  a_r_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
                              slv_rsp_o.r_valid && !slv_req_i.r_ready |=> slv_rsp_o.r_valid);
  a_r_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                slv_rsp_o.r_valid && !slv_req_i.r_ready |=>
                                $stable(slv_rsp_o.r));
  // AR to the port: held and stable until accepted.
  a_ar_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
                               mst_req_o.ar_valid && !mst_rsp_i.ar_ready |=>
                               mst_req_o.ar_valid && $stable(mst_req_o.ar));
  // The cache holds its AR and the port its R beat, stable, until taken.
  a_slv_ar_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                   slv_req_i.ar_valid && !slv_rsp_o.ar_ready |=>
                                   slv_req_i.ar_valid && $stable(slv_req_i.ar));
  a_mst_r_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                  mst_rsp_i.r_valid && !mst_req_o.r_ready |=>
                                  mst_rsp_i.r_valid && $stable(mst_rsp_i.r));
  // At most one slot per ID, so a beat finds at most one slot.
  a_hit_onehot : assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(hit_vec));
  // A slot is never completed twice toward the cache.
  a_no_second_completion : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                            (cache_done_q & (fwd_hs_vec | synth_hs_vec)) == '0);
  // verilog_format: on
`endif

endmodule
