// tb_fault_axi: self-checking test of ib_axi_timeout on the data master (all five channels).
//
// A cache-side master issues reads and writes with random IDs, lengths, backpressure and
// write data; a port-side responder answers each beat early, one cycle before the limit, at
// the limit (the same-cycle case), one cycle after it, or much later, with some error
// responses. A monitor keeps a model of every transaction written from doc/fault.rst ("AXI
// timeout unit"): the counter, the expiry, the completion beats, the quarantine, the W
// padding and the events with their deadline. Directed phases follow: limit 0, injection of
// SLVERR, DECERR and a missing response, stray responses and a late response that holds its
// ID. With HasWrite = 0 (tb_fault_axi_i) the same on the instruction master's read channels.
// Prints PASS <Name> or FAIL <Name> as its last line.
module tb_fault_axi #(
  parameter bit    HasWrite = 1'b1,
  parameter string Name = "tb_fault_axi"
);
  import "DPI-C" function void exit(int code);
  import ib_pkg::*;
  import ib_if_pkg::*;
  import ib_fault_pkg::*;

  `include "ib_axi_typedef.svh"
  `IB_AXI_TYPEDEF(axi, 32, 64, 4)

  localparam ib_cfg_t Cfg = IbCfgFtl;
  localparam int unsigned Slots = Cfg.AxiMaxReads;
  localparam int unsigned Ids = 16;
  localparam int unsigned RandomCycles = 60000;

  logic clk;
  logic rst_n;
  longint unsigned cycle;
  int unsigned errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------------------------
  axi_req_t      slv_req;
  axi_rsp_t      slv_rsp;
  axi_req_t      mst_req;
  axi_rsp_t      mst_rsp;
  logic [15:0]   limit;
  axi_inj_e      inj_mode;
  logic          inj_taken;
  ib_err_event_t ev;

  ib_axi_timeout #(
    .Cfg     (Cfg),
    .req_t   (axi_req_t),
    .rsp_t   (axi_rsp_t),
    .ax_t    (axi_ax_t),
    .w_t     (axi_w_t),
    .HasWrite(HasWrite),
    .Master  (!HasWrite)
  ) u_dut (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .slv_req_i  (slv_req),
    .slv_rsp_o  (slv_rsp),
    .mst_req_o  (mst_req),
    .mst_rsp_i  (mst_rsp),
    .limit_i    (limit),
    .inj_mode_i (inj_mode),
    .inj_taken_o(inj_taken),
    .event_o    (ev)
  );

  task automatic fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Stimulus controls
  // ---------------------------------------------------------------------------------------------
  bit          gen_reads;      // the master issues random reads
  bit          gen_writes;     // the master issues random writes
  int unsigned rready_pct;
  int unsigned bready_pct;
  int unsigned wvalid_pct;
  int unsigned arready_pct;
  int unsigned awready_pct;
  int unsigned wready_pct;
  int unsigned err_pct;        // responder answers SLVERR
  bit          resp_hold;      // responder sends nothing (directed phases)
  int unsigned long_gap;       // the "much later" gap

  // Gap before a response beat: early, limit - 1, limit, limit + 1 or long.
  function automatic int unsigned draw_gap();
    int unsigned r;
    r = $urandom_range(99);
    if (limit == 0) return (r < 90) ? $urandom_range(3) + 1 : long_gap;
    if (r < 60) return $urandom_range(3) + 1;
    if (r < 70) return (limit > 1) ? limit - 1 : 1;
    if (r < 82) return limit;
    if (r < 92) return limit + 1;
    return long_gap;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Cache-side master
  // ---------------------------------------------------------------------------------------------
  typedef struct {
    logic [3:0]  id;
    logic [7:0]  len;
    logic [63:0] data[$];
    logic [7:0]  strb[$];
  } wbeats_t;

  wbeats_t     mw_queue[$];      // writes whose AW was taken, in order, beats still to send
  int unsigned mw_beat;          // next beat of the head
  axi_ax_t     ar_directed[$];   // directed reads to issue
  axi_ax_t     aw_directed[$];

  function automatic axi_ax_t random_ax();
    axi_ax_t ax;
    ax = '0;
    ax.id = 4'($urandom_range(7));
    ax.addr = {$urandom_range(32'hFFFF), 3'b000, 13'h0} | 32'h8000_0000 |
              (32'($urandom_range(255)) << 3);
    ax.len = 8'($urandom_range(7));
    ax.size = 3'd3;
    ax.burst = AXI_BURST_INCR;
    return ax;
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      slv_req <= '0;
    end else begin
      // AR: keep an offer until it is taken
      if (!slv_req.ar_valid) begin
        if (ar_directed.size() != 0) begin
          slv_req.ar <= ar_directed.pop_front();
          slv_req.ar_valid <= 1'b1;
        end else if (gen_reads && ($urandom_range(99) < 30)) begin
          slv_req.ar <= random_ax();
          slv_req.ar_valid <= 1'b1;
        end
      end
      if (!slv_req.aw_valid) begin
        if (aw_directed.size() != 0) begin
          slv_req.aw <= aw_directed.pop_front();
          slv_req.aw_valid <= 1'b1;
        end else if (HasWrite && gen_writes && ($urandom_range(99) < 25)) begin
          slv_req.aw <= random_ax();
          slv_req.aw_valid <= 1'b1;
        end
      end
      // W: beats of the oldest taken AW
      if (!slv_req.w_valid && (mw_queue.size() != 0) && ($urandom_range(99) < wvalid_pct)) begin
        slv_req.w.data <= mw_queue[0].data[mw_beat];
        slv_req.w.strb <= mw_queue[0].strb[mw_beat];
        slv_req.w.last <= (mw_beat == int'(mw_queue[0].len));
        slv_req.w_valid <= 1'b1;
      end
      slv_req.r_ready <= ($urandom_range(99) < rready_pct);
      slv_req.b_ready <= ($urandom_range(99) < bready_pct);
    end
  end

  // Handshakes seen at the edge clear the offers (the driver above runs at the next negedge).
  always @(posedge clk) begin
    if (rst_n) begin
      if (slv_req.ar_valid && slv_rsp.ar_ready) slv_req.ar_valid <= 1'b0;
      if (slv_req.aw_valid && slv_rsp.aw_ready) begin
        wbeats_t wb;
        slv_req.aw_valid <= 1'b0;
        wb.id = slv_req.aw.id;
        wb.len = slv_req.aw.len;
        for (int unsigned k = 0; k <= slv_req.aw.len; k++) begin
          wb.data.push_back({slv_req.aw.addr, 24'(k), 4'(slv_req.aw.id), 4'hA});
          wb.strb.push_back(8'($urandom_range(254) + 1));
        end
        mw_queue.push_back(wb);
      end
      if (slv_req.w_valid && slv_rsp.w_ready) begin
        slv_req.w_valid <= 1'b0;
        if (slv_req.w.last) begin
          void'(mw_queue.pop_front());
          mw_beat = 0;
        end else begin
          mw_beat++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Port-side responder
  // ---------------------------------------------------------------------------------------------
  typedef struct {
    logic [3:0]      id;
    logic [31:0]     addr;
    logic [7:0]      len;
    longint unsigned ref_cycle;   // accept cycle, or the cycle the previous beat moved
    int unsigned     gap;
    int unsigned     beat;
  } resp_t;

  resp_t       rr_queue[$];   // reads waiting for their burst, in accept order
  resp_t       wr_queue[$];   // writes waiting for their W beats
  resp_t       b_queue[$];    // writes waiting for their B
  int unsigned pw_beat;       // W bursts received at the port whose AW has not come yet
  resp_t       stray_r[$];    // directed stray beats
  resp_t       stray_b[$];

  function automatic logic [63:0] port_data(logic [31:0] addr, int unsigned beat, logic [3:0] id);
    return {addr ^ 32'h5A5A_0000, 24'(beat), id, 4'h5};
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      mst_rsp <= '0;
    end else begin
      mst_rsp.ar_ready <= ($urandom_range(99) < arready_pct);
      mst_rsp.aw_ready <= ($urandom_range(99) < awready_pct);
      mst_rsp.w_ready <= ($urandom_range(99) < wready_pct);
      if (!mst_rsp.r_valid && !resp_hold) begin
        if (stray_r.size() != 0) begin
          mst_rsp.r.id <= stray_r[0].id;
          mst_rsp.r.data <= 64'hDEAD;
          mst_rsp.r.resp <= AXI_RESP_OKAY;
          mst_rsp.r.last <= 1'b1;
          mst_rsp.r_valid <= 1'b1;
        end else if ((rr_queue.size() != 0) &&
                     (cycle >= rr_queue[0].ref_cycle + longint'(rr_queue[0].gap))) begin
          mst_rsp.r.id <= rr_queue[0].id;
          mst_rsp.r.data <= port_data(rr_queue[0].addr, rr_queue[0].beat, rr_queue[0].id);
          mst_rsp.r.resp <= ($urandom_range(99) < err_pct) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
          mst_rsp.r.last <= (rr_queue[0].beat == int'(rr_queue[0].len));
          mst_rsp.r_valid <= 1'b1;
        end
      end
      if (!mst_rsp.b_valid && !resp_hold) begin
        if (stray_b.size() != 0) begin
          mst_rsp.b.id <= stray_b[0].id;
          mst_rsp.b.resp <= AXI_RESP_OKAY;
          mst_rsp.b_valid <= 1'b1;
        end else if ((b_queue.size() != 0) &&
                     (cycle >= b_queue[0].ref_cycle + longint'(b_queue[0].gap))) begin
          mst_rsp.b.id <= b_queue[0].id;
          mst_rsp.b.resp <= ($urandom_range(99) < err_pct) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
          mst_rsp.b_valid <= 1'b1;
        end
      end
    end
  end

  // The negedge driver sets valid at cycle c - 1/2; the offer counts from edge c (the next
  // posedge), so the gap is measured in posedge cycles: offered at ref + gap.
  always @(posedge clk) begin
    if (rst_n) begin
      if (mst_req.ar_valid && mst_rsp.ar_ready) begin
        resp_t r;
        r.id = mst_req.ar.id;
        r.addr = mst_req.ar.addr;
        r.len = mst_req.ar.len;
        r.ref_cycle = cycle;
        r.gap = draw_gap() - 1;
        r.beat = 0;
        rr_queue.push_back(r);
      end
      if (mst_rsp.r_valid && mst_req.r_ready) begin
        mst_rsp.r_valid <= 1'b0;
        if (stray_r.size() != 0 && mst_rsp.r.data == 64'hDEAD) begin
          void'(stray_r.pop_front());
        end else if (mst_rsp.r.last) begin
          void'(rr_queue.pop_front());
          if (rr_queue.size() != 0 && rr_queue[0].ref_cycle < cycle) begin
            rr_queue[0].ref_cycle = cycle;
          end
        end else begin
          rr_queue[0].beat++;
          rr_queue[0].ref_cycle = cycle;
          rr_queue[0].gap = draw_gap() - 1;
        end
      end
      if (mst_req.aw_valid && mst_rsp.aw_ready) begin
        resp_t r;
        r.id = mst_req.aw.id;
        r.addr = mst_req.aw.addr;
        r.len = mst_req.aw.len;
        r.ref_cycle = cycle;
        r.gap = 0;
        r.beat = 0;
        wr_queue.push_back(r);
      end
      // W may reach the port before its AW (padding of an expired write): pair them in order.
      if (mst_req.w_valid && mst_rsp.w_ready && mst_req.w.last) pw_beat++;
      if ((pw_beat != 0) && (wr_queue.size() != 0)) begin
        resp_t r;
        r = wr_queue.pop_front();
        pw_beat--;
        r.ref_cycle = cycle;
        r.gap = draw_gap() - 1;
        b_queue.push_back(r);
      end
      if (mst_rsp.b_valid && mst_req.b_ready) begin
        mst_rsp.b_valid <= 1'b0;
        if (stray_b.size() != 0 && mst_rsp.b.id == stray_b[0].id) begin
          void'(stray_b.pop_front());
        end else begin
          void'(b_queue.pop_front());
          if (b_queue.size() != 0 && b_queue[0].ref_cycle < cycle) begin
            b_queue[0].ref_cycle = cycle;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Model and checks (doc/fault.rst, "AXI timeout unit")
  // ---------------------------------------------------------------------------------------------
  typedef struct {
    bit              active;
    logic [31:0]     addr;
    logic [7:0]      len;
    bit              port_acc;     // the port accepted the address
    bit              absorbed;     // missing-response injection
    logic [1:0]      force_resp;
    bit              injected;
    int unsigned     cnt;          // the specification's counter
    bit              late;         // expired
    bit              err_seen;
    int unsigned     cache_beats;  // beats (R) given to the cache
    int unsigned     port_beats;   // beats (R) from the port
    bit              cache_done;
    bit              port_done;
    int unsigned     cw_beats;     // W beats the cache gave
    int unsigned     pw_beats;     // W beats the port got
    logic [63:0]     wdata[$];
    logic [7:0]      wstrb[$];
  } txn_t;

  typedef struct {
    ib_err_src_e     src;
    logic [3:0]      id;
    logic [31:0]     addr;
    logic [6:0]      syn_mask;     // syndrome bits that must match
    logic [6:0]      syndrome;
    longint unsigned deadline;
  } exp_ev_t;

  function automatic txn_t new_txn();
    txn_t t;
    t.active = 0;
    t.addr = 0;
    t.len = 0;
    t.port_acc = 0;
    t.absorbed = 0;
    t.force_resp = 0;
    t.injected = 0;
    t.cnt = 0;
    t.late = 0;
    t.err_seen = 0;
    t.cache_beats = 0;
    t.port_beats = 0;
    t.cache_done = 0;
    t.port_done = 0;
    t.cw_beats = 0;
    t.pw_beats = 0;
    t.wdata.delete();
    t.wstrb.delete();
    return t;
  endfunction

  txn_t            rd_m[Ids];
  txn_t            wr_m[Ids];
  logic [3:0]      cw_order[$];    // write IDs in AW take order (cache side W)
  logic [3:0]      pw_order[$];    // the same order, for the port side W
  exp_ev_t         exp_events[$];
  bit              open_valid;
  logic [3:0]      open_id;
  int unsigned     n_timeouts;
  int unsigned     n_boundary;     // beats offered exactly at the limit
  int unsigned     n_reads;
  int unsigned     n_writes;
  int unsigned     n_pads;

  localparam longint unsigned TmoDeadline = 1 + 2 * Slots;  // doc/fault.rst, rule 10
  localparam longint unsigned ErrDeadline = 4 + 4 * Slots;

  function automatic void expect_event(ib_err_src_e src, logic [3:0] id, logic [31:0] addr,
                                       logic [6:0] mask, logic [6:0] syn, longint unsigned dl);
    exp_ev_t e;
    e.src = src;
    e.id = id;
    e.addr = addr;
    e.syn_mask = mask;
    e.syndrome = syn;
    e.deadline = dl;
    exp_events.push_back(e);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < Ids; i++) begin
        rd_m[i].active = 0;
        wr_m[i].active = 0;
      end
      cw_order.delete();
      pw_order.delete();
      open_valid = 0;
    end else begin
      logic [Ids-1:0] r_offered;
      logic [Ids-1:0] b_offered;
      logic [Ids-1:0] rd_prog;
      logic [Ids-1:0] wr_prog;
      bit             cache_r_hs;
      bit             port_r_hs;
      bit             cache_b_hs;
      bit             port_b_hs;
      bit             r_passed;
      bit             b_passed;
      r_offered = '0;
      b_offered = '0;
      rd_prog = '0;
      wr_prog = '0;
      cache_r_hs = slv_rsp.r_valid && slv_req.r_ready;
      port_r_hs = mst_rsp.r_valid && mst_req.r_ready;
      cache_b_hs = slv_rsp.b_valid && slv_req.b_ready;
      port_b_hs = mst_rsp.b_valid && mst_req.b_ready;
      r_passed = 0;
      b_passed = 0;

      // Offers of the port (they hold the counter and win at the limit)
      if (mst_rsp.r_valid && rd_m[mst_rsp.r.id].active && rd_m[mst_rsp.r.id].port_acc &&
          !rd_m[mst_rsp.r.id].port_done) begin
        r_offered[mst_rsp.r.id] = 1;
      end
      if (mst_rsp.b_valid && wr_m[mst_rsp.b.id].active && wr_m[mst_rsp.b.id].port_acc &&
          !wr_m[mst_rsp.b.id].port_done) begin
        b_offered[mst_rsp.b.id] = 1;
      end

      // Expiry
      for (int i = 0; i < Ids; i++) begin
        if (rd_m[i].active && !rd_m[i].late && !rd_m[i].cache_done && (limit != 0) &&
            (rd_m[i].cnt >= limit) && !r_offered[i]) begin
          rd_m[i].late = 1;
          n_timeouts++;
          expect_event(ERR_SRC_AXI_TIMEOUT, 4'(i), rd_m[i].addr, 7'h07 | 7'h04, {
                       4'b0, rd_m[i].injected, AXI_RESP_SLVERR}, cycle + TmoDeadline);
        end
        if (rd_m[i].active && !rd_m[i].late && r_offered[i] && (rd_m[i].cnt == limit) &&
            (mst_rsp.r_valid && !$past(
            mst_rsp.r_valid
          ))) begin
          n_boundary++;
        end
        if (wr_m[i].active && !wr_m[i].late && !wr_m[i].cache_done && (limit != 0) &&
            (wr_m[i].cnt >= limit) && !b_offered[i]) begin
          wr_m[i].late = 1;
          n_timeouts++;
          expect_event(ERR_SRC_AXI_TIMEOUT, 4'(i), wr_m[i].addr, 7'h07, {
                       4'b0, wr_m[i].injected, AXI_RESP_SLVERR}, cycle + TmoDeadline);
        end
      end

      // AR and AW taken from the cache
      if (slv_req.ar_valid && slv_rsp.ar_ready) begin
        logic [3:0] id;
        id = slv_req.ar.id;
        if (rd_m[id].active) fail($sformatf("AR of ID %0d taken while one is outstanding", id));
        rd_m[id] = new_txn();
        rd_m[id].active = 1;
        rd_m[id].addr = slv_req.ar.addr;
        rd_m[id].len = slv_req.ar.len;
        rd_m[id].absorbed = inj_taken && (inj_mode == AXI_INJ_DROP);
        rd_m[id].injected = inj_taken;
        rd_m[id].force_resp = !inj_taken ? 2'b00 : (inj_mode == AXI_INJ_SLVERR) ? 2'b10 :
                              (inj_mode == AXI_INJ_DECERR) ? 2'b11 : 2'b00;
        rd_m[id].port_done = rd_m[id].absorbed;
        rd_m[id].cnt = 0;
        rd_prog[id] = 1;
        n_reads++;
      end
      if (slv_req.aw_valid && slv_rsp.aw_ready) begin
        logic [3:0] id;
        bit inj_here;
        id = slv_req.aw.id;
        inj_here = inj_taken && !(slv_req.ar_valid && slv_rsp.ar_ready);
        if (wr_m[id].active) fail($sformatf("AW of ID %0d taken while one is outstanding", id));
        wr_m[id] = new_txn();
        wr_m[id].active = 1;
        wr_m[id].addr = slv_req.aw.addr;
        wr_m[id].len = slv_req.aw.len;
        wr_m[id].absorbed = inj_here && (inj_mode == AXI_INJ_DROP);
        wr_m[id].injected = inj_here;
        wr_m[id].force_resp = !inj_here ? 2'b00 : (inj_mode == AXI_INJ_SLVERR) ? 2'b10 :
                              (inj_mode == AXI_INJ_DECERR) ? 2'b11 : 2'b00;
        wr_m[id].port_done = wr_m[id].absorbed;
        wr_prog[id] = 1;
        cw_order.push_back(id);
        if (!wr_m[id].absorbed) pw_order.push_back(id);
        n_writes++;
      end

      // Addresses at the port
      if (mst_req.ar_valid && mst_rsp.ar_ready) begin
        logic [3:0] id;
        id = mst_req.ar.id;
        if (!rd_m[id].active || rd_m[id].port_acc || rd_m[id].absorbed) begin
          fail($sformatf("unexpected AR of ID %0d at the port", id));
        end else begin
          if (mst_req.ar.addr != rd_m[id].addr || mst_req.ar.len != rd_m[id].len)
            fail("AR at the port differs from the cache's");
          rd_m[id].port_acc = 1;
          rd_prog[id] = 1;
        end
      end
      if (mst_req.aw_valid && mst_rsp.aw_ready) begin
        logic [3:0] id;
        id = mst_req.aw.id;
        if (!wr_m[id].active || wr_m[id].port_acc || wr_m[id].absorbed) begin
          fail($sformatf("unexpected AW of ID %0d at the port", id));
        end else begin
          if (mst_req.aw.addr != wr_m[id].addr || mst_req.aw.len != wr_m[id].len)
            fail("AW at the port differs from the cache's");
          wr_m[id].port_acc = 1;
          wr_prog[id] = 1;
        end
      end

      // R at the port and at the cache
      if (port_r_hs) begin
        logic [3:0] id;
        id = mst_rsp.r.id;
        if (!r_offered[id]) begin
          // stray: must not reach the cache
          if (cache_r_hs && slv_rsp.r.data == mst_rsp.r.data && slv_rsp.r.id == id)
            fail("a stray R beat reached the cache");
          expect_event(ERR_SRC_AXI_READ, id, 32'h0, 7'h08, 7'h08, cycle + ErrDeadline);
        end else if (rd_m[id].late) begin
          if (cache_r_hs && slv_rsp.r.id == id && slv_rsp.r.data == mst_rsp.r.data)
            fail($sformatf("late R beat of ID %0d reached the cache", id));
          rd_m[id].port_beats++;
          if (mst_rsp.r.last) rd_m[id].port_done = 1;
        end else begin
          logic [1:0] want_resp;
          want_resp = (rd_m[id].force_resp != 0) ? rd_m[id].force_resp : mst_rsp.r.resp;
          if (!cache_r_hs || slv_rsp.r.id != id || slv_rsp.r.data != mst_rsp.r.data ||
              slv_rsp.r.resp != want_resp || slv_rsp.r.last != mst_rsp.r.last) begin
            fail($sformatf("R beat of ID %0d not passed to the cache unchanged", id));
          end
          r_passed = 1;
          if (want_resp[1] && !rd_m[id].err_seen) begin
            rd_m[id].err_seen = 1;
            expect_event(ERR_SRC_AXI_READ, id, rd_m[id].addr, 7'h07, {
                         4'b0, rd_m[id].force_resp != 0, want_resp}, cycle + ErrDeadline);
          end
          rd_m[id].port_beats++;
          rd_m[id].cache_beats++;
          rd_prog[id] = 1;
          if (mst_rsp.r.last) begin
            rd_m[id].port_done = 1;
            rd_m[id].cache_done = 1;
          end
        end
      end
      if (cache_r_hs) begin
        logic [3:0] id;
        id = slv_rsp.r.id;
        if (open_valid && open_id != id) fail("R beats interleaved at the cache");
        open_valid = !slv_rsp.r.last;
        open_id = id;
        if (!r_passed) begin
          if (!rd_m[id].active || !rd_m[id].late || rd_m[id].cache_done) begin
            fail($sformatf("completion R beat of ID %0d without a timeout", id));
          end else begin
            if (slv_rsp.r.data != 0 || slv_rsp.r.resp != AXI_RESP_SLVERR)
              fail("completion beat is not SLVERR with zero data");
            rd_m[id].cache_beats++;
            if (slv_rsp.r.last != (rd_m[id].cache_beats == int'(rd_m[id].len) + 1))
              fail($sformatf(
                   "RLAST of the completion of ID %0d on beat %0d of %0d",
                   id,
                   rd_m[id].cache_beats,
                   rd_m[id].len + 1
                   ));
            if (slv_rsp.r.last) rd_m[id].cache_done = 1;
          end
        end
      end

      // W at the cache and at the port
      if (slv_req.w_valid && slv_rsp.w_ready) begin
        if (cw_order.size() == 0) begin
          fail("W beat taken before its AW");
        end else begin
          logic [3:0] id;
          id = cw_order[0];
          wr_m[id].wdata.push_back(slv_req.w.data);
          wr_m[id].wstrb.push_back(slv_req.w.strb);
          wr_m[id].cw_beats++;
          if (!wr_m[id].late && !wr_m[id].absorbed) wr_prog[id] = 1;
          if (slv_req.w.last) void'(cw_order.pop_front());
        end
      end
      if (mst_req.w_valid && mst_rsp.w_ready) begin
        if (pw_order.size() == 0) begin
          fail("W beat at the port without an AW");
        end else begin
          logic [3:0] id;
          int unsigned k;
          id = pw_order[0];
          k = wr_m[id].pw_beats;
          if (mst_req.w.strb == 0) begin
            n_pads++;
            if (!wr_m[id].late) fail($sformatf("W beat of ID %0d with WSTRB 0 before expiry", id));
          end else if (k >= wr_m[id].wdata.size() || mst_req.w.data != wr_m[id].wdata[k] ||
                       mst_req.w.strb != wr_m[id].wstrb[k]) begin
            fail($sformatf("W beat %0d of ID %0d at the port differs from the cache's", k, id));
          end
          if (mst_req.w.last != (k == int'(wr_m[id].len)))
            fail($sformatf("WLAST of ID %0d at the port on beat %0d", id, k));
          wr_m[id].pw_beats++;
          if (mst_req.w.last) void'(pw_order.pop_front());
        end
      end

      // B at the port and at the cache
      if (port_b_hs) begin
        logic [3:0] id;
        id = mst_rsp.b.id;
        if (!b_offered[id]) begin
          if (cache_b_hs && slv_rsp.b.id == id && slv_rsp.b.resp == mst_rsp.b.resp)
            fail("a stray B reached the cache");
          expect_event(ERR_SRC_AXI_WRITE, id, 32'h0, 7'h08, 7'h08, cycle + ErrDeadline);
        end else if (wr_m[id].late) begin
          // A completion B of the same ID may go to the cache in this cycle (checked below).
          wr_m[id].port_done = 1;
        end else begin
          logic [1:0] want_resp;
          want_resp = (wr_m[id].force_resp != 0) ? wr_m[id].force_resp : mst_rsp.b.resp;
          if (!cache_b_hs || slv_rsp.b.id != id || slv_rsp.b.resp != want_resp)
            fail($sformatf("B of ID %0d not passed to the cache", id));
          b_passed = 1;
          if (want_resp[1]) begin
            expect_event(ERR_SRC_AXI_WRITE, id, wr_m[id].addr, 7'h07, {
                         4'b0, wr_m[id].force_resp != 0, want_resp}, cycle + ErrDeadline);
          end
          wr_m[id].port_done = 1;
          wr_m[id].cache_done = 1;
        end
      end
      if (cache_b_hs && !b_passed) begin
        logic [3:0] id;
        id = slv_rsp.b.id;
        if (!wr_m[id].active || !wr_m[id].late || wr_m[id].cache_done) begin
          fail($sformatf("completion B of ID %0d without a timeout", id));
        end else begin
          if (slv_rsp.b.resp != AXI_RESP_SLVERR) fail("completion B is not SLVERR");
          if (wr_m[id].cw_beats != int'(wr_m[id].len) + 1)
            fail($sformatf("completion B of ID %0d before its last W beat", id));
          wr_m[id].cache_done = 1;
        end
      end

      // Counters of the specification
      for (int i = 0; i < Ids; i++) begin
        if (rd_prog[i]) rd_m[i].cnt = 1;
        else if (!r_offered[i] && rd_m[i].active && !rd_m[i].late) rd_m[i].cnt++;
        if (wr_prog[i]) wr_m[i].cnt = 1;
        else if (!b_offered[i] && wr_m[i].active && !wr_m[i].late) wr_m[i].cnt++;
        if (rd_m[i].active && rd_m[i].cache_done && rd_m[i].port_done) rd_m[i].active = 0;
        if (wr_m[i].active && wr_m[i].cache_done && wr_m[i].port_done &&
            (wr_m[i].absorbed || wr_m[i].pw_beats == int'(wr_m[i].len) + 1)) begin
          wr_m[i].active = 0;
        end
      end

      // Events
      if (ev.uncorrected || ev.corrected || ev.fatal) begin
        int found;
        found = -1;
        for (int j = 0; j < exp_events.size(); j++) begin
          if (found < 0 && exp_events[j].src == ev.src && exp_events[j].id == ev.id &&
              (exp_events[j].syn_mask == 7'h08 || exp_events[j].addr == ev.addr) &&
              ((ev.syndrome & exp_events[j].syn_mask) == exp_events[j].syndrome)) begin
            found = j;
          end
        end
        if (found < 0) begin
          fail($sformatf(
               "unexpected event src %0d id %0d addr %h syndrome %h",
               ev.src,
               ev.id,
               ev.addr,
               ev.syndrome
               ));
        end else begin
          if (cycle > exp_events[found].deadline)
            fail($sformatf(
                 "event src %0d id %0d %0d cycles late",
                 ev.src,
                 ev.id,
                 cycle - exp_events[found].deadline
                 ));
          exp_events.delete(found);
        end
        if (!ev.uncorrected || ev.fatal || ev.corrected || ev.master != !HasWrite)
          fail("event class or master wrong");
      end
      foreach (exp_events[j]) begin
        if (cycle > exp_events[j].deadline + 100) begin
          fail($sformatf(
               "expected event src %0d id %0d never came", exp_events[j].src, exp_events[j].id));
          exp_events.delete(j);
          break;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------------------------
  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  function automatic bit quiet();
    for (int i = 0; i < Ids; i++) begin
      if (rd_m[i].active || wr_m[i].active) return 0;
    end
    return !slv_req.ar_valid && !slv_req.aw_valid && (mw_queue.size() == 0) &&
           (exp_events.size() == 0) && (rr_queue.size() == 0) && (b_queue.size() == 0);
  endfunction

  task automatic drain(string phase);
    int unsigned n;
    gen_reads = 0;
    gen_writes = 0;
    n = 0;
    while (!quiet() && n < 20000) begin
      @(posedge clk);
      n++;
    end
    if (!quiet()) begin
      fail($sformatf("%s: traffic did not drain", phase));
      for (int i = 0; i < Ids; i++) begin
        if (rd_m[i].active)
          $display(
            "  read %0d: acc %0d late %0d cache_done %0d port_done %0d beats %0d/%0d",
            i,
            rd_m[i].port_acc,
            rd_m[i].late,
            rd_m[i].cache_done,
            rd_m[i].port_done,
            rd_m[i].cache_beats,
            rd_m[i].port_beats
          );
        if (wr_m[i].active)
          $display(
            "  write %0d: acc %0d late %0d cache_done %0d port_done %0d w %0d/%0d len %0d",
            i,
            wr_m[i].port_acc,
            wr_m[i].late,
            wr_m[i].cache_done,
            wr_m[i].port_done,
            wr_m[i].cw_beats,
            wr_m[i].pw_beats,
            wr_m[i].len
          );
      end
      $display("  ar %0d aw %0d mw %0d ev %0d rr %0d b %0d wr %0d", slv_req.ar_valid,
               slv_req.aw_valid, mw_queue.size(), exp_events.size(), rr_queue.size(),
               b_queue.size(), wr_queue.size());
    end
    wait_cycles(5);
  endtask

  function automatic axi_ax_t make_ax(logic [3:0] id, logic [31:0] addr, logic [7:0] len);
    axi_ax_t ax;
    ax = '0;
    ax.id = id;
    ax.addr = addr;
    ax.len = len;
    ax.size = 3'd3;
    ax.burst = AXI_BURST_INCR;
    return ax;
  endfunction

  initial begin
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    limit = 16'd12;
    inj_mode = AXI_INJ_NONE;
    gen_reads = 0;
    gen_writes = 0;
    rready_pct = 80;
    bready_pct = 80;
    wvalid_pct = 80;
    arready_pct = 70;
    awready_pct = 70;
    wready_pct = 85;
    err_pct = 3;
    resp_hold = 0;
    long_gap = 40;
    mw_beat = 0;
    pw_beat = 0;
    n_timeouts = 0;
    n_boundary = 0;
    n_reads = 0;
    n_writes = 0;
    n_pads = 0;
    wait_cycles(5);
    rst_n = 1'b1;

    // Random traffic, limit 12, responses early, at the limit and late
    gen_reads = 1;
    gen_writes = 1;
    wait_cycles(RandomCycles / 2);
    // Same with a slow port and a slow cache
    arready_pct = 30;
    wready_pct = 40;
    rready_pct = 40;
    bready_pct = 50;
    wait_cycles(RandomCycles / 4);
    // Reset in the middle of traffic
    @(negedge clk);
    rst_n = 1'b0;
    rr_queue.delete();
    wr_queue.delete();
    b_queue.delete();
    pw_beat = 0;
    mw_queue.delete();
    mw_beat = 0;
    exp_events.delete();
    wait_cycles(3);
    @(negedge clk);
    rst_n = 1'b1;
    arready_pct = 70;
    wready_pct = 85;
    rready_pct = 80;
    bready_pct = 80;
    limit = 16'd3;
    wait_cycles(RandomCycles / 4);
    drain("random");

    // Limit 0: no timeout however late the responses
    limit = 16'd0;
    long_gap = 60;
    gen_reads = 1;
    gen_writes = 1;
    wait_cycles(3000);
    drain("limit 0");
    limit = 16'd12;
    long_gap = 40;
    err_pct = 0;

    // Injection: SLVERR on the next read, DECERR on the next write, missing responses
    @(negedge clk);
    inj_mode = AXI_INJ_SLVERR;
    ar_directed.push_back(make_ax(4'd9, 32'h8000_1000, 8'd3));
    wait (inj_taken);
    @(negedge clk);
    inj_mode = AXI_INJ_NONE;
    drain("inject SLVERR");
    if (HasWrite) begin
      @(negedge clk);
      inj_mode = AXI_INJ_DECERR;
      aw_directed.push_back(make_ax(4'd10, 32'h8000_2000, 8'd1));
      wait (inj_taken);
      @(negedge clk);
      inj_mode = AXI_INJ_NONE;
      drain("inject DECERR");
    end else begin
      @(negedge clk);
      inj_mode = AXI_INJ_DECERR;
      ar_directed.push_back(make_ax(4'd10, 32'h8000_2000, 8'd1));
      wait (inj_taken);
      @(negedge clk);
      inj_mode = AXI_INJ_NONE;
      drain("inject DECERR");
    end
    @(negedge clk);
    inj_mode = AXI_INJ_DROP;
    ar_directed.push_back(make_ax(4'd11, 32'h8000_3000, 8'd2));
    wait (inj_taken);
    if (HasWrite) begin
      @(negedge clk);
      inj_mode = AXI_INJ_DROP;
      aw_directed.push_back(make_ax(4'd12, 32'h8000_4000, 8'd2));
      wait (inj_taken);
    end
    @(negedge clk);
    inj_mode = AXI_INJ_NONE;
    drain("inject missing response");
    if (rd_m[11].absorbed || wr_m[12].absorbed) begin
      // both completed (the model frees them); nothing else to check here
    end

    // Stray responses
    begin
      resp_t s;
      s = '{default: 0};
      s.id = 4'd13;
      stray_r.push_back(s);
      if (HasWrite) stray_b.push_back(s);
    end
    wait_cycles(50);
    drain("stray");

    // A late response that does not come holds its ID: a second read of that ID waits
    resp_hold = 1;
    ar_directed.push_back(make_ax(4'd14, 32'h8000_5000, 8'd0));
    wait_cycles(40);
    ar_directed.push_back(make_ax(4'd14, 32'h8000_6000, 8'd0));
    wait_cycles(100);
    if (!slv_req.ar_valid || rd_m[14].addr != 32'h8000_5000)
      fail("a read of a quarantined ID was taken");
    resp_hold = 0;
    drain("quarantine");

    $display("reads %0d writes %0d timeouts %0d boundary beats %0d pad beats %0d", n_reads,
             n_writes, n_timeouts, n_boundary, n_pads);
    if (n_timeouts < 50 || n_boundary < 20 || (HasWrite && n_pads < 1))
      fail("too few timeouts, boundary beats or pads");
    if (errors == 0) begin
      $display("PASS %s", Name);
    end else begin
      $display("FAIL %s (%0d errors)", Name, errors);
    end
    $finish;
  end

  // The whole run is bounded.
  initial begin
    #(10 * 400000);
    $display("FAIL %s (time-out)", Name);
    $finish;
  end

endmodule
