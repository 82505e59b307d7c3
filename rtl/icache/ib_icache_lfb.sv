// ib_icache_lfb: line-fill buffers of the I-cache and its AXI4 read-only master.
//
// Cfg.IcacheFillBufs buffers, each one outstanding line read with its own AXI ID (the buffer
// index). A demand miss reads with a WRAP burst that starts at the missed beat; a next-line
// prefetch with an INCR burst from beat 0. One AR register: an allocation loads it and it is
// held until ARREADY. R beats are routed by RID (responses of different IDs in any order) and
// stored at their beat position; each beat is visible to lookups in the cycle after it
// arrives. A complete buffer with OKAY on every beat is written into the cache arrays, one
// 64-bit block a cycle while wr_ready_i grants the port, the tag in the last cycle, and then
// freed; a buffer with an error beat, or discarded by maintenance, is freed without a write.
// Discarded buffers absorb their remaining beats and never hit. Error beats raise one AXI
// read error event per buffer, held until the cache takes it. RREADY is always high.
// Latency: AR in the cycle after the allocation; a beat is readable one cycle after RVALID.
module ib_icache_lfb #(
  parameter ib_pkg::ib_cfg_t Cfg = ib_pkg::IbCfgFtl,
  parameter type axi_req_t = logic,
  parameter type axi_rsp_t = logic,
  localparam int unsigned LineBits = 32 - $clog2(Cfg.IcacheLineBytes),
  localparam int unsigned WaysBits = (Cfg.IcacheWays > 1) ? $clog2(Cfg.IcacheWays) : 1
) (
  // Clock and reset
  input  logic                 clk_i,
  input  logic                 rst_ni,
  // Allocation of a line read (demand or prefetch)
  input  logic                 alloc_valid_i,      // taken only when the matching ready is high
  input  logic                 alloc_prefetch_i,   // next-line prefetch: INCR from beat 0
  input  logic [LineBits-1:0]  alloc_line_i,
  input  logic [1:0]           alloc_blk_i,        // demand: fetch block to read first
  input  logic [WaysBits-1:0]  alloc_way_i,        // way the line is written into
  input  logic                 alloc_user_i,       // U-mode fetch (ARPROT[0] = 0)
  output logic                 alloc_ready_o,      // a buffer and the AR register are free
  output logic                 alloc_pf_ready_o,   // a buffer beyond the demand reserve is free
  // Lookup of the oldest request: its line and fetch block
  input  logic [LineBits-1:0]  lk_line_i,
  input  logic [1:0]           lk_blk_i,
  input  logic                 lk_taken_i,         // the lookup is answered from the buffer
  output logic                 lk_hit_o,           // a live buffer holds the line
  output logic                 lk_avail_o,         // and the block has arrived
  output logic [63:0]          lk_data_o,
  output logic [1:0]           lk_err_o,           // per 32-bit word: error response
  output logic                 lk_pf_first_o,      // first use of a prefetched line
  output logic [LineBits-1:0]  lk_buf_line_o,      // line of the hit buffer
  // Probe for a prefetch: a live buffer already holds the line
  input  logic [LineBits-1:0]  probe_line_i,
  output logic                 probe_hit_o,
  // Maintenance
  input  logic                 discard_all_i,
  input  logic                 discard_line_valid_i,
  input  logic [LineBits-1:0]  discard_line_i,
  // Write of a complete buffer into the arrays
  output logic                 wr_valid_o,
  input  logic                 wr_ready_i,         // the arrays take the block this cycle
  output logic [LineBits-1:0]  wr_line_o,
  output logic [WaysBits-1:0]  wr_way_o,
  output logic [1:0]           wr_blk_o,
  output logic [63:0]          wr_data_o,
  output logic                 wr_last_o,          // last block: the tag is written too
  // AXI4 instruction master (read channels only)
  output axi_req_t             axi_req_o,
  input  axi_rsp_t             axi_rsp_i,
  // AXI read error event (SLVERR, DECERR), held until taken
  output logic                 axi_err_valid_o,
  output logic [31:0]          axi_err_addr_o,
  output logic [1:0]           axi_err_resp_o,
  output logic [3:0]           axi_err_id_o,
  input  logic                 axi_err_ready_i
);
  import ib_pkg::*;
  import ib_if_pkg::*;

  localparam int unsigned Nb = Cfg.IcacheFillBufs;
  localparam int unsigned BeatBytes = Cfg.AxiDataWidth / 8;
  localparam int unsigned Beats = Cfg.IcacheLineBytes / BeatBytes;
  localparam int unsigned BeatBits = $clog2(Beats);
  localparam int unsigned WordsPerBeat = BeatBytes / 4;
  localparam int unsigned IdxBits = (Nb > 1) ? $clog2(Nb) : 1;
  localparam int unsigned BlocksPerLine = Cfg.IcacheLineBytes / FetchBytes;

  if (Cfg.AxiDataWidth != 64 && Cfg.AxiDataWidth != 32) begin : g_bad_width
    $fatal(1, "ib_icache_lfb: ib_cfg_t.AxiDataWidth must be 32 or 64, is %0d", Cfg.AxiDataWidth);
  end
  if (Nb < 1 || Nb > 16 || Nb > (1 << Cfg.AxiIdWidth)) begin : g_bad_reads
    $fatal(1, "ib_icache_lfb: ib_cfg_t.IcacheFillBufs must be 1..16 and fit the IDs, is %0d", Nb);
  end
  if (BlocksPerLine != 4) begin : g_bad_line
    $fatal(1, "ib_icache_lfb: ib_cfg_t.IcacheLineBytes must be 32, is %0d", Cfg.IcacheLineBytes);
  end

  typedef logic [IdxBits-1:0] idx_t;
  typedef logic [BeatBits-1:0] beat_t;
  typedef logic [Beats-1:0] beat_mask_t;

  // ---------------------------------------------------------------------------------------------
  // Buffer state
  // ---------------------------------------------------------------------------------------------
  logic [Nb-1:0]         valid_q;       // allocated, beats outstanding or not yet written
  logic [Nb-1:0]         discard_q;     // dropped by maintenance: absorb beats, never hit
  logic [Nb-1:0]         prefetch_q;    // a prefetched line not yet used by a fetch
  logic [Nb-1:0]         evt_q;         // an error beat not yet reported
  logic [LineBits-1:0]   line_q[Nb];
  logic [WaysBits-1:0]   way_q[Nb];
  beat_t                 start_q[Nb];   // first beat of the burst
  beat_t                 cnt_q[Nb];     // beats received, modulo Beats
  beat_mask_t            arrived_q[Nb];
  beat_mask_t            err_q[Nb];
  logic [1:0]            resp_q[Nb];    // response of the first error beat
  logic [BeatBytes*8-1:0] data_q[Nb][Beats];

  logic [Nb-1:0] complete;
  logic [Nb-1:0] live;                  // valid and not discarded: may hit

  for (genvar b = 0; b < Nb; b++) begin : g_status
    assign complete[b] = valid_q[b] && (&arrived_q[b]);
    assign live[b] = valid_q[b] && !discard_q[b];
  end

  // ---------------------------------------------------------------------------------------------
  // Free buffers and allocation
  // ---------------------------------------------------------------------------------------------
  logic                    ar_valid_q;
  logic [$clog2(Nb+1)-1:0] free_cnt;
  idx_t                    free_idx;
  logic                    alloc;

  always_comb begin
    free_cnt = '0;
    free_idx = '0;
    for (int b = Nb - 1; b >= 0; b--) begin
      if (!valid_q[b]) begin
        free_idx = idx_t'(b);
      end
    end
    for (int b = 0; b < Nb; b++) begin
      free_cnt = free_cnt + {{($clog2(Nb + 1) - 1) {1'b0}}, !valid_q[b]};
    end
  end

  assign alloc_ready_o = !ar_valid_q && (free_cnt != '0);
  // With more than two buffers one is kept free of prefetches for a demand miss; with two, a
  // prefetch may take the second (a demand miss then waits for the first line to complete).
  localparam int unsigned PfReserve = (Nb > 2) ? 1 : 0;
  assign alloc_pf_ready_o = !ar_valid_q && (32'(free_cnt) >= PfReserve + 1);
  assign alloc = alloc_valid_i && (alloc_prefetch_i ? alloc_pf_ready_o : alloc_ready_o);

  // ---------------------------------------------------------------------------------------------
  // AR channel: one registered request, held until ARREADY
  // ---------------------------------------------------------------------------------------------
  logic [3:0]  ar_id_q;
  logic [31:0] ar_addr_q;
  logic        ar_wrap_q;
  logic        ar_user_q;
  logic        ar_taken;

  assign ar_taken = ar_valid_q && axi_rsp_i.ar_ready;

  always_comb begin
    axi_req_o = '0;
    axi_req_o.ar.id = ar_id_q[$bits(axi_req_o.ar.id)-1:0];
    axi_req_o.ar.addr = ar_addr_q;
    axi_req_o.ar.len = 8'(Beats - 1);
    axi_req_o.ar.size = 3'($clog2(BeatBytes));
    axi_req_o.ar.burst = ar_wrap_q ? AXI_BURST_WRAP : AXI_BURST_INCR;
    axi_req_o.ar.lock = 1'b0;
    axi_req_o.ar.cache = 4'b1111;  // write-back, read-allocate: normal cacheable memory
    axi_req_o.ar.prot = {1'b1, 1'b0, !ar_user_q};  // instruction, secure, privileged if M
    axi_req_o.ar.qos = '0;
    axi_req_o.ar_valid = ar_valid_q;
    axi_req_o.r_ready = 1'b1;
    axi_req_o.b_ready = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
    end else if (alloc) begin
      ar_valid_q <= 1'b1;
    end else if (ar_taken) begin
      ar_valid_q <= 1'b0;
    end
  end

  beat_t alloc_start;
  assign alloc_start = alloc_prefetch_i ? '0 : beat_t'(alloc_blk_i * (FetchBytes / BeatBytes));

  always_ff @(posedge clk_i) begin
    if (alloc) begin
      ar_id_q <= 4'(free_idx);
      ar_addr_q <= {alloc_line_i, 5'(alloc_start) * 5'(BeatBytes)};
      ar_wrap_q <= !alloc_prefetch_i;
      ar_user_q <= alloc_user_i;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // R channel: the beat goes to the buffer named by RID
  // ---------------------------------------------------------------------------------------------
  idx_t  r_idx;
  beat_t r_beat;
  logic  r_err;

  assign r_idx = idx_t'(axi_rsp_i.r.id);
  assign r_beat = start_q[r_idx] + cnt_q[r_idx];
  assign r_err = axi_rsp_i.r.resp == AXI_RESP_SLVERR || axi_rsp_i.r.resp == AXI_RESP_DECERR;

  // ---------------------------------------------------------------------------------------------
  // Write of a complete buffer into the arrays: the lowest complete good buffer, kept until
  // its last block is written
  // ---------------------------------------------------------------------------------------------
  logic  wr_busy_q;
  idx_t  wr_idx_q;
  logic [1:0] wr_blk_q;
  logic  wr_cand;
  idx_t  wr_cand_idx;
  idx_t  wr_idx;
  logic  wr_done;

  always_comb begin
    wr_cand = 1'b0;
    wr_cand_idx = '0;
    for (int b = Nb - 1; b >= 0; b--) begin
      if (complete[b] && !discard_q[b] && err_q[b] == '0) begin
        wr_cand = 1'b1;
        wr_cand_idx = idx_t'(b);
      end
    end
  end

  assign wr_idx = wr_busy_q ? wr_idx_q : wr_cand_idx;
  assign wr_valid_o = (wr_busy_q || wr_cand) && !discard_q[wr_idx];
  assign wr_line_o = line_q[wr_idx];
  assign wr_way_o = way_q[wr_idx];
  assign wr_blk_o = wr_blk_q;
  assign wr_last_o = wr_blk_q == 2'd3;
  assign wr_done = wr_valid_o && wr_ready_i && wr_last_o;

  always_comb begin
    wr_data_o = '0;
    for (int unsigned k = 0; k < FetchBytes / BeatBytes; k++) begin
      wr_data_o[k*BeatBytes*8+:BeatBytes*8] =
        data_q[wr_idx][beat_t'(32'(wr_blk_q) * (FetchBytes / BeatBytes) + k)];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_busy_q <= 1'b0;
      wr_idx_q <= '0;
      wr_blk_q <= '0;
    end else if (wr_busy_q && discard_q[wr_idx_q]) begin
      // Maintenance dropped the line being written; the walk that follows clears its tag.
      wr_busy_q <= 1'b0;
      wr_blk_q <= '0;
    end else if (wr_valid_o && wr_ready_i) begin
      wr_busy_q <= !wr_last_o;
      wr_idx_q <= wr_idx;
      wr_blk_q <= wr_blk_q + 2'd1;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Lookups
  // ---------------------------------------------------------------------------------------------
  logic [Nb-1:0] lk_match;
  logic [Nb-1:0] probe_match;
  idx_t          lk_idx;

  always_comb begin
    lk_idx = '0;
    for (int b = 0; b < Nb; b++) begin
      lk_match[b] = live[b] && line_q[b] == lk_line_i;
      probe_match[b] = live[b] && line_q[b] == probe_line_i;
    end
    for (int b = Nb - 1; b >= 0; b--) begin
      if (lk_match[b]) begin
        lk_idx = idx_t'(b);
      end
    end
  end

  assign lk_hit_o = |lk_match;
  assign probe_hit_o = |probe_match;
  assign lk_pf_first_o = lk_hit_o && prefetch_q[lk_idx];
  assign lk_buf_line_o = line_q[lk_idx];

  always_comb begin
    lk_avail_o = 1'b1;
    lk_data_o = '0;
    lk_err_o = '0;
    for (int unsigned k = 0; k < FetchBytes / BeatBytes; k++) begin
      beat_t bt;
      bt = beat_t'(32'(lk_blk_i) * (FetchBytes / BeatBytes) + k);
      lk_avail_o = lk_avail_o && arrived_q[lk_idx][bt];
      lk_data_o[k*BeatBytes*8+:BeatBytes*8] = data_q[lk_idx][bt];
      for (int unsigned w = 0; w < WordsPerBeat; w++) begin
        lk_err_o[k*WordsPerBeat+w] = err_q[lk_idx][bt];
      end
    end
    lk_avail_o = lk_avail_o && lk_hit_o;
  end

  // ---------------------------------------------------------------------------------------------
  // Error event: the lowest buffer with an unreported error beat
  // ---------------------------------------------------------------------------------------------
  idx_t evt_idx;

  always_comb begin
    evt_idx = '0;
    for (int b = Nb - 1; b >= 0; b--) begin
      if (evt_q[b]) begin
        evt_idx = idx_t'(b);
      end
    end
  end

  assign axi_err_valid_o = |evt_q;
  assign axi_err_addr_o = {line_q[evt_idx], 5'b0};
  assign axi_err_resp_o = resp_q[evt_idx];
  assign axi_err_id_o = 4'(evt_idx);

  // ---------------------------------------------------------------------------------------------
  // Buffer registers
  // ---------------------------------------------------------------------------------------------
  for (genvar b = 0; b < Nb; b++) begin : g_buf
    logic alloc_here;
    logic beat_here;
    logic free_here;
    logic discard_here;

    assign alloc_here = alloc && free_idx == idx_t'(b);
    assign beat_here = axi_rsp_i.r_valid && r_idx == idx_t'(b) && valid_q[b] && !complete[b];
    // Freed once complete: after the write of its last block, or at once when it holds an
    // error beat or was discarded. A complete buffer never waits for a beat, so its ID is free.
    assign free_here = complete[b] && (discard_q[b] || err_q[b] != '0 ||
                                       (wr_done && wr_idx == idx_t'(b)));
    assign discard_here = valid_q[b] && (discard_all_i ||
                                         (discard_line_valid_i && line_q[b] == discard_line_i));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[b] <= 1'b0;
        discard_q[b] <= 1'b0;
        prefetch_q[b] <= 1'b0;
        evt_q[b] <= 1'b0;
        cnt_q[b] <= '0;
        arrived_q[b] <= '0;
        err_q[b] <= '0;
      end else begin
        if (alloc_here) begin
          valid_q[b] <= 1'b1;
          discard_q[b] <= 1'b0;
          prefetch_q[b] <= alloc_prefetch_i;
          cnt_q[b] <= '0;
          arrived_q[b] <= '0;
          err_q[b] <= '0;
        end else if (free_here) begin
          valid_q[b] <= 1'b0;
          discard_q[b] <= 1'b0;
          prefetch_q[b] <= 1'b0;
        end else begin
          if (discard_here) begin
            discard_q[b] <= 1'b1;
          end
          if (lk_taken_i && lk_idx == idx_t'(b)) begin
            prefetch_q[b] <= 1'b0;
          end
        end
        if (beat_here) begin
          cnt_q[b] <= cnt_q[b] + beat_t'(1);
          arrived_q[b][r_beat] <= 1'b1;
          err_q[b][r_beat] <= r_err;
        end
        if (beat_here && r_err && err_q[b] == '0) begin
          evt_q[b] <= 1'b1;
        end else if (axi_err_ready_i && evt_idx == idx_t'(b)) begin
          evt_q[b] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (alloc_here) begin
        line_q[b] <= alloc_line_i;
        way_q[b] <= alloc_way_i;
        start_q[b] <= alloc_start;
      end
      if (beat_here) begin
        data_q[b][r_beat] <= axi_rsp_i.r.data;
      end
      if (beat_here && r_err && err_q[b] == '0) begin
        resp_q[b] <= axi_rsp_i.r.resp;
      end
    end
  end

  // The write channel of the bundle is unused: the instruction master only reads.
  logic unused_rsp;
  assign unused_rsp = ^{axi_rsp_i.aw_ready, axi_rsp_i.w_ready, axi_rsp_i.b, axi_rsp_i.b_valid,
                        axi_rsp_i.r.last};

`ifndef SYNTHESIS
  // verilog_format: off  (keeps the assertions laid out by hand)
  // AR is held with a stable payload until ARREADY.
  a_ar_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
                               ar_valid_q && !axi_rsp_i.ar_ready |=> ar_valid_q);
  a_ar_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                 ar_valid_q && !axi_rsp_i.ar_ready |=> $stable(axi_req_o.ar));
  // Every R beat belongs to a buffer still waiting for beats; RLAST marks its last beat.
  a_r_expected : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                  axi_rsp_i.r_valid |-> valid_q[r_idx] && !complete[r_idx]);
  a_r_last : assert property (@(posedge clk_i) disable iff (!rst_ni)
                              axi_rsp_i.r_valid |-> axi_rsp_i.r.last ==
                                                    (32'(cnt_q[r_idx]) == Beats - 1));
  // At most one live buffer per line.
  a_one_buffer_per_line : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                           $onehot0(lk_match));
  a_alloc_new_line : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                      alloc |-> !(|(live & lk_match) && lk_line_i == alloc_line_i)
                                                && !(probe_hit_o && probe_line_i == alloc_line_i));
  // verilog_format: on
`endif

endmodule
