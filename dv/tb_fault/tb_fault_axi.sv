// tb_fault_axi: self-checking test of the AXI master adapter ib_axi_timeout on the data master.
//
// A cache-side master issues reads and writes with random IDs, lengths, backpressure and
// write data; a port-side responder answers each beat early, one cycle before the limit, at
// the limit (the same-cycle case), one cycle after it, or much later, with some error
// responses. A monitor keeps a model of every transaction written from doc/fault.rst ("AXI
// master adapters"), keyed by transaction: the pin ID taken at the pins, the counter counted
// at the pins, the expiry, the completion beats, the quarantine, the W padding, the events
// with their deadline and the one-cycle R and B registers between the pins and the cache.
// Directed phases follow: limit 0, injection of SLVERR, DECERR and a missing response, stray
// responses, a late response that quarantines its pin ID while the cache ID goes on under
// another pin ID and its release, an address (and on the data master a W beat) that the port
// does not accept (isolation, refused requests, release, the late response counted), and core
// resets with traffic in flight (open writes padded and logged, responses absorbed; while the
// adapter's core_run_i is low the cache side drives random bits on every request field, as a
// clear of the cache's flops may, and none may be taken). With
// HasWrite = 0 (tb_fault_axi_i) the same on the instruction master's read channels.
// Prints PASS <Name> or FAIL <Name> as its last line.
module tb_fault_axi #(
  parameter bit    HasWrite = 1'b1,
  parameter string Name = "tb_fault_axi"
);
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
  logic rst_n;        // power-on reset of the adapter
  logic core_rst_n;   // core reset of the cache side
  longint unsigned cycle;
  int unsigned errors;
  longint unsigned dbg_from;  // +dbg_from=, +dbg_to=: print the handshakes of these cycles
  longint unsigned dbg_to;

  initial begin
    dbg_from = 0;
    dbg_to = 0;
    void'($value$plusargs("dbg_from=%d", dbg_from));
    void'($value$plusargs("dbg_to=%d", dbg_to));
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------------------------
  axi_req_t        slv_req;
  axi_rsp_t        slv_rsp;
  axi_req_t        mst_req;
  axi_rsp_t        mst_rsp;
  logic [15:0]     limit;
  logic [15:0]     hs_limit;
  axi_inj_e        inj_mode;
  logic            inj_taken;
  ib_err_event_t   ev;
  axi_mst_ctrl_t   ctrl;
  axi_mst_status_t status;

  logic            iso_release;
  logic [15:0]     quar_release;
  logic            late_clear;

  assign ctrl = '{
      hs_limit: hs_limit,
      iso_release: iso_release,
      quar_release: quar_release,
      late_clear: late_clear
    };

  ib_axi_timeout #(
    .Cfg     (Cfg),
    .req_t   (axi_req_t),
    .rsp_t   (axi_rsp_t),
    .ax_t    (axi_ax_t),
    .w_t     (axi_w_t),
    .r_t     (axi_r_t),
    .b_t     (axi_b_t),
    .HasWrite(HasWrite),
    .Master  (!HasWrite)
  ) u_dut (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .core_run_i (core_rst_n),
    .slv_req_i  (slv_req),
    .slv_rsp_o  (slv_rsp),
    .mst_req_o  (mst_req),
    .mst_rsp_i  (mst_rsp),
    .limit_i    (limit),
    .ctrl_i     (ctrl),
    .status_o   (status),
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
  bit          cache_in_reset; // the cache side is held in its core reset
  bit          cache_junk;     // ... and drives random bits on its request (core_run_i low)
  int unsigned rready_pct;
  int unsigned bready_pct;
  int unsigned wvalid_pct;
  int unsigned arready_pct;
  int unsigned awready_pct;
  int unsigned wready_pct;
  int unsigned err_pct;        // responder answers SLVERR
  bit          resp_hold;      // responder sends nothing (directed phases)
  int unsigned long_gap;       // the "much later" gap
  int unsigned force_gap;      // every gap, when not 0
  int          burst_delta;    // the responder's next read bursts are this many beats long

  // Gap before a response beat: early, one cycle before the limit, at the limit, one cycle
  // after it, or long (force_gap, when set, for the directed sweep of the same-cycle case).
  function automatic int unsigned draw_gap();
    int unsigned r;
    r = $urandom_range(99);
    if (force_gap != 0) return force_gap;
    if (limit == 0) return (r < 90) ? $urandom_range(3) + 1 : long_gap;
    // Long gaps are rare: a late response waits behind the in-order responder's queue, and
    // while every slot is quarantined the adapter refuses every read.
    if (r < 55) return $urandom_range(3) + 1;
    if (r < 68) return (limit > 1) ? limit - 1 : 1;
    if (r < 86) return limit;
    if (r < 97) return limit + 1;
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
    if (!rst_n || cache_in_reset) begin
      if (rst_n && cache_junk) begin
        logic [$bits(axi_req_t)-1:0] junk;
        for (int unsigned k = 0; k < $bits(axi_req_t); k++) junk[k] = 1'($urandom_range(1));
        slv_req <= axi_req_t'(junk);
      end else begin
        slv_req <= '0;
      end
      mw_queue.delete();
      mw_beat = 0;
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
    if (rst_n && !cache_in_reset) begin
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
    int              delta;       // beats more (or fewer) than the address asked for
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
          mst_rsp.r.last <= (int'(rr_queue[0].beat) == int'(rr_queue[0].len) + rr_queue[0].delta);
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
        r.delta = burst_delta;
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
  // Model and checks (doc/fault.rst, "AXI master adapters")
  // ---------------------------------------------------------------------------------------------
  typedef struct {
    bit              is_wr;
    logic [3:0]      cid;          // the cache's ID
    logic [3:0]      pid;          // the pin ID, once its address was seen at the pins
    logic [31:0]     addr;
    logic [7:0]      len;
    bit              port_acc;     // the port accepted the address
    bit              absorbed;     // missing-response injection
    bit              refused;      // answered at once (isolated or every slot quarantined)
    bit              orphan;       // issued before a core reset
    logic [1:0]      force_resp;
    bit              injected;
    int unsigned     cnt;          // the specification's counter
    bit              late;         // expired
    bit              err_seen;
    int unsigned     cache_beats;  // beats (R) given to the cache
    int unsigned     port_beats;   // beats (R) taken at the pins
    bit              short_burst;  // RLAST came early: the adapter completes the burst
    bit              cache_done;
    bit              port_done;
    int unsigned     cw_beats;     // W beats the cache gave
    int unsigned     pw_beats;     // W beats the port got
    logic [63:0]     wdata[$];
    logic [7:0]      wstrb[$];
  } txn_t;

  typedef struct {
    ib_err_src_e     src;
    bit              any_id;
    logic [3:0]      id;
    bit              any_addr;
    logic [31:0]     addr;
    logic [6:0]      syn_mask;     // syndrome bits that must match
    logic [6:0]      syndrome;
    bit              fatal;
    bit              optional;     // may be left out (a report while one is pending)
    longint unsigned deadline;
  } exp_ev_t;

  // A response beat taken at the pins, held in the adapter's R or B register until it leaves
  // (to the cache, or dropped).
  typedef struct {
    int          h;                // its transaction, -1 for a stray
    logic [63:0] data;
    logic [1:0]  resp;
    bit          last;             // the port's RLAST
    bit          clast;            // RLAST as the cache gets it (on beat len)
    bit          len_err;          // the port's RLAST disagrees with the beats asked for
  } rbeat_t;

  txn_t        t[int];
  rbeat_t      rq[$];
  rbeat_t      bq[$];
  int          next_h;
  int          rd_live[Ids];     // cache ID -> read the cache still waits for, or -1
  int          wr_live[Ids];
  int          rd_pin[Ids];      // pin ID -> read whose response is still due, or -1
  int          wr_pin[Ids];
  int          ar_pend[$];       // reads taken for the pins, address not seen there yet
  int          aw_pend[$];
  int          cw_order[$];      // writes in AW take order (cache side W)
  int          pw_order[$];      // writes whose W beats go to the pins
  exp_ev_t     exp_events[$];
  bit          open_valid;
  logic [3:0]  open_id;
  int unsigned n_timeouts;
  int unsigned n_boundary;       // beats offered exactly at the limit
  int unsigned n_reads;
  int unsigned n_writes;
  int unsigned n_pads;
  int unsigned n_refused;
  int unsigned n_cuts;
  int unsigned n_late;           // late responses the adapter must count
  bit          iso_expected;
  bit          stray_optional;
  bit          r_valid_prev;     // the pins offered an R beat in the previous cycle

  localparam longint unsigned TmoDeadline = 2 + 2 * Slots;  // doc/fault.rst, rule 11
  localparam longint unsigned ErrDeadline = 5 + 4 * Slots;

  function automatic void expect_ev(ib_err_src_e src, bit any_id, logic [3:0] id, bit any_addr,
                                    logic [31:0] addr, logic [6:0] mask, logic [6:0] syn, bit fatal,
                                    bit optional, longint unsigned dl);
    exp_ev_t e;
    e.src = src;
    e.any_id = any_id;
    e.id = id;
    e.any_addr = any_addr;
    e.addr = addr;
    e.syn_mask = mask;
    e.syndrome = syn;
    e.fatal = fatal;
    e.optional = optional;
    e.deadline = dl;
    exp_events.push_back(e);
  endfunction

  function automatic int new_txn(bit is_wr, axi_ax_t ax);
    txn_t x;
    x.is_wr = is_wr;
    x.cid = ax.id;
    x.pid = 0;
    x.addr = ax.addr;
    x.len = ax.len;
    x.port_acc = 0;
    x.absorbed = 0;
    x.refused = 0;
    x.orphan = 0;
    x.force_resp = 0;
    x.injected = 0;
    x.cnt = 1;
    x.late = 0;
    x.err_seen = 0;
    x.cache_beats = 0;
    x.port_beats = 0;
    x.short_burst = 0;
    x.cache_done = 0;
    x.port_done = 0;
    x.cw_beats = 0;
    x.pw_beats = 0;
    t[next_h] = x;
    next_h++;
    return next_h - 1;
  endfunction

  function automatic void model_clear();
    t.delete();
    for (int i = 0; i < Ids; i++) begin
      rd_live[i] = -1;
      wr_live[i] = -1;
      rd_pin[i] = -1;
      wr_pin[i] = -1;
    end
    ar_pend.delete();
    aw_pend.delete();
    rq.delete();
    bq.delete();
    cw_order.delete();
    pw_order.delete();
    exp_events.delete();
    open_valid = 0;
    n_late = 0;
    iso_expected = 0;
  endfunction

  // A response beat of transaction h waits in the adapter.
  function automatic bit in_reg(int h, bit is_wr);
    if (is_wr) begin
      foreach (bq[k]) if (bq[k].h == h) return 1;
    end else begin
      foreach (rq[k]) if (rq[k].h == h) return 1;
    end
    return 0;
  endfunction

  // Quarantined slots of one direction (expired, response still due).
  function automatic int unsigned quarantined(bit is_wr);
    int unsigned n;
    n = 0;
    foreach (t[h]) begin
      if (t[h].is_wr == is_wr && t[h].late && !t[h].port_done && !t[h].refused) n++;
    end
    return n;
  endfunction

  // A core reset of the cache side: every transaction is orphaned.
  function automatic void model_core_reset();
    foreach (t[h]) begin
      if (!t[h].refused) begin
        if (t[h].is_wr && !t[h].late && !t[h].absorbed && !t[h].orphan &&
            (t[h].cw_beats != int'(t[h].len) + 1)) begin
          // The missing W beats go out with WSTRB 0: data lost, logged after the reset.
          n_cuts++;
          expect_ev(ERR_SRC_AXI_WRITE, 1, 0, 0, t[h].addr, 7'h40, 7'h40, 1, 0,
                    cycle + 200 + ErrDeadline);
        end
        t[h].orphan = 1;
      end
      t[h].cache_done = 1;
    end
    foreach (t[h]) begin
      if (t[h].refused) t.delete(h);
    end
    for (int i = 0; i < Ids; i++) begin
      rd_live[i] = -1;
      wr_live[i] = -1;
    end
    cw_order.delete();
    open_valid = 0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      model_clear();
    end else begin
      logic [Ids-1:0] rd_prog_pin;
      int             rd_prog[int];
      int             wr_prog[int];
      bit             cache_r_hs;
      bit             port_r_hs;
      bit             cache_b_hs;
      bit             port_b_hs;
      bit             refuse_rd;
      bit             refuse_wr;
      int             r_wait;      // read offered at the pins
      int             b_wait;
      int             w_stall;     // write whose W beat waits at the pins
      bit             r_port_beat; // the cache took the beat of the R register
      bit             waiting_at[int];
      bit             b_port_beat;
      rd_prog_pin = '0;
      rd_prog.delete();
      wr_prog.delete();
      cache_r_hs = slv_rsp.r_valid && slv_req.r_ready;
      port_r_hs = mst_rsp.r_valid && mst_req.r_ready;
      cache_b_hs = slv_rsp.b_valid && slv_req.b_ready;
      port_b_hs = mst_rsp.b_valid && mst_req.b_ready;
      // The adapter decides a refusal from its registered state (before this cycle's expiry).
      refuse_rd = status.iso || (quarantined(0) == Slots);
      refuse_wr = status.iso || (quarantined(1) == Slots);
      r_wait = mst_rsp.r_valid ? rd_pin[mst_rsp.r.id] : -1;
      if (r_wait >= 0 && (!t[r_wait].port_acc || t[r_wait].port_done)) r_wait = -1;
      b_wait = mst_rsp.b_valid ? wr_pin[mst_rsp.b.id] : -1;
      if (b_wait >= 0 && (!t[b_wait].port_acc || t[b_wait].port_done)) b_wait = -1;
      w_stall = (mst_req.w_valid && !mst_rsp.w_ready && pw_order.size() != 0) ? pw_order[0] : -1;

      if (cycle >= dbg_from && cycle < dbg_to) begin
        if (slv_req.ar_valid && slv_rsp.ar_ready)
          $display("%0d cache AR cid %0d len %0d", cycle, slv_req.ar.id, slv_req.ar.len);
        if (mst_req.ar_valid && mst_rsp.ar_ready)
          $display("%0d pin AR pid %0d len %0d", cycle, mst_req.ar.id, mst_req.ar.len);
        if (port_r_hs)
          $display(
            "%0d pin R pid %0d last %0d r_wait %0d", cycle, mst_rsp.r.id, mst_rsp.r.last, r_wait
          );
        if (mst_rsp.r_valid && !mst_req.r_ready)
          $display("%0d pin R pid %0d offered, not taken", cycle, mst_rsp.r.id);
        if (cache_r_hs)
          $display(
            "%0d cache R cid %0d last %0d resp %0d data %h",
            cycle,
            slv_rsp.r.id,
            slv_rsp.r.last,
            slv_rsp.r.resp,
            slv_rsp.r.data
          );
      end
      // Progress seen at the pins in this cycle (it wins over an expiry of the same cycle)
      if (mst_req.ar_valid && mst_rsp.ar_ready && ar_pend.size() != 0) rd_prog[ar_pend[0]] = 1;
      if (port_r_hs && r_wait >= 0) rd_prog[r_wait] = 1;
      if (mst_req.aw_valid && mst_rsp.aw_ready && aw_pend.size() != 0) wr_prog[aw_pend[0]] = 1;
      if (mst_req.w_valid && mst_rsp.w_ready && pw_order.size() != 0) wr_prog[pw_order[0]] = 1;
      if (port_b_hs && b_wait >= 0) wr_prog[b_wait] = 1;
      if (slv_req.w_valid && slv_rsp.w_ready && cw_order.size() != 0) begin
        int h;
        h = cw_order[0];
        if (!t[h].late && !t[h].absorbed && !t[h].refused && !t[h].orphan) wr_prog[h] = 1;
      end
      if (cache_r_hs && rd_live[slv_rsp.r.id] >= 0 && t[rd_live[slv_rsp.r.id]].late)
        rd_prog[rd_live[slv_rsp.r.id]] = 1;
      if (cache_b_hs && wr_live[slv_rsp.b.id] >= 0 && t[wr_live[slv_rsp.b.id]].late)
        wr_prog[wr_live[slv_rsp.b.id]] = 1;

      // Expiry. waiting_at: a response beat of the transaction is at the pins or in the
      // adapter's register at the start of this cycle (it holds the counter).
      waiting_at.delete();
      foreach (t[h]) begin
        waiting_at[h] = (t[h].is_wr ? (b_wait == h) : (r_wait == h)) || in_reg(h, t[h].is_wr);
      end
      foreach (t[h]) begin
        bit          waiting;
        bit          hs_phase;
        int unsigned lim;
        // A short burst is completed by the adapter at once, not by a timeout.
        if (!t[h].refused && !t[h].late && !t[h].short_burst &&
            !(t[h].port_done && t[h].cache_done)) begin
          waiting = t[h].is_wr ? (b_wait == h) : (r_wait == h);
          waiting = waiting || in_reg(h, t[h].is_wr);
          hs_phase = (!t[h].port_acc && !t[h].absorbed) || (t[h].is_wr && w_stall == h);
          lim = hs_phase ? hs_limit : limit;
          if (!waiting && !(t[h].is_wr ? wr_prog.exists(
              h
            ) : rd_prog.exists(
              h
            )) && lim != 0 && t[h].cnt >= lim) begin
            logic [6:0] syn;
            t[h].late = 1;
            n_timeouts++;
            syn = {1'b0, 1'b0, !t[h].port_acc, 1'b0, t[h].injected, AXI_RESP_SLVERR};
            if (t[h].is_wr) begin
              syn[AxiSynWrite] = 1'b1;
              syn[AxiSynWChan] = (w_stall == h);
            end
            if (hs_phase && !t[h].absorbed) iso_expected = 1;
            expect_ev(ERR_SRC_AXI_TIMEOUT, !t[h].port_acc, t[h].pid, 0, t[h].addr, 7'h7F, syn, 0, 0,
                      cycle + TmoDeadline);
          end
          if (!t[h].is_wr && !t[h].late && r_wait == h && t[h].cnt == limit && !r_valid_prev) begin
            n_boundary++;
          end
        end
      end

      // AR and AW taken from the cache
      if (slv_req.ar_valid && slv_rsp.ar_ready) begin
        int h;
        logic [3:0] id;
        id = slv_req.ar.id;
        if (rd_live[id] >= 0) fail($sformatf("AR of ID %0d taken while one is outstanding", id));
        h = new_txn(0, slv_req.ar);
        rd_live[id] = h;
        rd_prog[h] = 1;
        if (refuse_rd) begin
          t[h].refused = 1;
          t[h].port_done = 1;
          n_refused++;
          expect_ev(ERR_SRC_AXI_READ, 0, 0, 0, slv_req.ar.addr, 7'h13, 7'h12, 0, 1,
                    cycle + ErrDeadline);
        end else begin
          t[h].absorbed = inj_taken && (inj_mode == AXI_INJ_DROP);
          t[h].injected = inj_taken;
          t[h].force_resp = !inj_taken ? 2'b00 : (inj_mode == AXI_INJ_SLVERR) ? 2'b10 :
                            (inj_mode == AXI_INJ_DECERR) ? 2'b11 : 2'b00;
          t[h].port_done = t[h].absorbed;
          if (!t[h].absorbed) ar_pend.push_back(h);
        end
        n_reads++;
      end
      if (slv_req.aw_valid && slv_rsp.aw_ready) begin
        int h;
        logic [3:0] id;
        bit inj_here;
        id = slv_req.aw.id;
        inj_here = inj_taken && !(slv_req.ar_valid && slv_rsp.ar_ready);
        if (wr_live[id] >= 0) fail($sformatf("AW of ID %0d taken while one is outstanding", id));
        h = new_txn(1, slv_req.aw);
        wr_live[id] = h;
        wr_prog[h] = 1;
        cw_order.push_back(h);
        if (refuse_wr) begin
          t[h].refused = 1;
          t[h].port_done = 1;
          n_refused++;
          expect_ev(ERR_SRC_AXI_WRITE, 0, 0, 0, slv_req.aw.addr, 7'h13, 7'h12, 0, 1,
                    cycle + ErrDeadline);
        end else begin
          t[h].absorbed = inj_here && (inj_mode == AXI_INJ_DROP);
          t[h].injected = inj_here;
          t[h].force_resp = !inj_here ? 2'b00 : (inj_mode == AXI_INJ_SLVERR) ? 2'b10 :
                            (inj_mode == AXI_INJ_DECERR) ? 2'b11 : 2'b00;
          t[h].port_done = t[h].absorbed;
          if (!t[h].absorbed) begin
            aw_pend.push_back(h);
            pw_order.push_back(h);
          end
        end
        n_writes++;
      end

      // Addresses at the pins: in take order, each under a pin ID no other transaction holds
      if (mst_req.ar_valid && mst_rsp.ar_ready) begin
        if (ar_pend.size() == 0) begin
          fail("unexpected AR at the port");
        end else begin
          int h;
          logic [3:0] p;
          h = ar_pend.pop_front();
          p = mst_req.ar.id;
          if (mst_req.ar.addr != t[h].addr || mst_req.ar.len != t[h].len)
            fail("AR at the port differs from the cache's");
          if (rd_pin[p] >= 0 || wr_pin[p] >= 0)
            fail($sformatf("pin ID %0d used by two transactions", p));
          t[h].pid = p;
          t[h].port_acc = 1;
          rd_pin[p] = h;
        end
      end
      if (mst_req.aw_valid && mst_rsp.aw_ready) begin
        if (aw_pend.size() == 0) begin
          fail("unexpected AW at the port");
        end else begin
          int h;
          logic [3:0] p;
          h = aw_pend.pop_front();
          p = mst_req.aw.id;
          if (mst_req.aw.addr != t[h].addr || mst_req.aw.len != t[h].len)
            fail("AW at the port differs from the cache's");
          if (rd_pin[p] >= 0 || wr_pin[p] >= 0 ||
              (mst_req.ar_valid && mst_rsp.ar_ready && mst_req.ar.id == p))
            fail($sformatf("pin ID %0d used by two transactions", p));
          t[h].pid = p;
          t[h].port_acc = 1;
          wr_pin[p] = h;
        end
      end

      // R: a beat taken at the pins waits in the adapter's R register (rq) and leaves it when
      // the cache takes it or, for a late, orphaned or stray beat, as soon as it is first.
      r_port_beat = 0;
      if (rq.size() != 0) begin
        rbeat_t hd;
        hd = rq[0];
        if (hd.h < 0 || !t.exists(
            hd.h
          ) || t[hd.h].late || t[hd.h].orphan || t[hd.h].cache_done) begin
          void'(rq.pop_front());
          if (hd.h >= 0 && t.exists(hd.h) && hd.last) begin
            t[hd.h].port_done = 1;
            if (t[hd.h].late) n_late++;
          end
        end else if (cache_r_hs && slv_rsp.r.id == t[hd.h].cid) begin
          r_port_beat = 1;
          if (slv_rsp.r.data != hd.data || slv_rsp.r.resp != hd.resp ||
              slv_rsp.r.last != hd.clast) begin
            fail($sformatf("R beat of ID %0d not passed to the cache unchanged", slv_rsp.r.id));
          end
          if ((slv_rsp.r.resp[1] && !t[hd.h].err_seen) || hd.len_err) begin
            expect_ev(ERR_SRC_AXI_READ, 0, t[hd.h].pid, 0, t[hd.h].addr, 7'h47, {
                      hd.len_err, 3'b0, t[hd.h].force_resp != 0, slv_rsp.r.resp}, 0, 0,
                      cycle + ErrDeadline);
            if (slv_rsp.r.resp[1]) t[hd.h].err_seen = 1;
          end
          void'(rq.pop_front());
          t[hd.h].cache_beats++;
          if (hd.clast) t[hd.h].cache_done = 1;
          if (hd.last) t[hd.h].port_done = 1;
          if (hd.last && !hd.clast) t[hd.h].short_burst = 1;
        end
      end
      if (port_r_hs) begin
        rbeat_t nb;
        nb.h = r_wait;
        nb.data = mst_rsp.r.data;
        nb.resp = (r_wait >= 0 && t[r_wait].force_resp != 0) ? t[r_wait].force_resp :
                                                               mst_rsp.r.resp;
        nb.last = mst_rsp.r.last;
        nb.clast = mst_rsp.r.last;
        nb.len_err = 0;
        if (r_wait >= 0) begin
          nb.clast = (t[r_wait].port_beats == int'(t[r_wait].len));
          nb.len_err = (nb.clast != mst_rsp.r.last);
          if (nb.len_err && !nb.resp[1]) nb.resp = AXI_RESP_SLVERR;
          t[r_wait].port_beats++;
        end
        rq.push_back(nb);
        if (r_wait < 0) begin
          expect_ev(ERR_SRC_AXI_READ, 0, mst_rsp.r.id, 1, 0, 7'h08, 7'h08, 0, stray_optional,
                    cycle + ErrDeadline);
        end else if (mst_rsp.r.last) begin
          rd_pin[t[r_wait].pid] = -1;
        end
      end
      if (cache_r_hs) begin
        int h;
        logic [3:0] id;
        id = slv_rsp.r.id;
        h = rd_live[id];
        if (slv_rsp.r.data == 64'hDEAD) fail("a stray R beat reached the cache");
        if (open_valid && open_id != id) fail("R beats interleaved at the cache");
        open_valid = !slv_rsp.r.last;
        open_id = id;
        if (h < 0) begin
          fail($sformatf("R beat of ID %0d with no read outstanding", id));
        end else if (r_port_beat) begin
          // checked above
        end else if (!t[h].late && !t[h].refused && !t[h].short_burst) begin
          fail($sformatf("completion R beat of ID %0d without a timeout", id));
        end else begin
          if (slv_rsp.r.data != 0 || slv_rsp.r.resp != AXI_RESP_SLVERR)
            fail("completion beat is not SLVERR with zero data");
          t[h].cache_beats++;
          if (slv_rsp.r.last != (t[h].cache_beats == int'(t[h].len) + 1))
            fail($sformatf(
                 "RLAST of the completion of ID %0d on beat %0d of %0d",
                 id,
                 t[h].cache_beats,
                 t[h].len + 1
                 ));
          if (slv_rsp.r.last) t[h].cache_done = 1;
        end
        if (h >= 0 && t[h].cache_done) rd_live[id] = -1;
      end

      // W at the cache and at the pins
      if (slv_req.w_valid && slv_rsp.w_ready) begin
        if (cw_order.size() == 0) begin
          fail("W beat taken before its AW");
        end else begin
          int h;
          h = cw_order[0];
          t[h].wdata.push_back(slv_req.w.data);
          t[h].wstrb.push_back(slv_req.w.strb);
          t[h].cw_beats++;
          if (slv_req.w.last) void'(cw_order.pop_front());
        end
      end
      if (mst_req.w_valid && mst_rsp.w_ready) begin
        if (pw_order.size() == 0) begin
          fail("W beat at the port without an AW");
        end else begin
          int h;
          int unsigned k;
          h = pw_order[0];
          k = t[h].pw_beats;
          if (mst_req.w.strb == 0) begin
            n_pads++;
            if (!t[h].late && !t[h].orphan)
              fail($sformatf("W beat of ID %0d with WSTRB 0 before expiry", t[h].cid));
          end else if (k >= t[h].wdata.size() || mst_req.w.data != t[h].wdata[k] ||
                       mst_req.w.strb != t[h].wstrb[k]) begin
            fail($sformatf("W beat %0d of ID %0d at the port differs from the cache's", k, t[h].cid
                 ));
          end
          if (mst_req.w.last != (k == int'(t[h].len)))
            fail($sformatf("WLAST of ID %0d at the port on beat %0d", t[h].cid, k));
          t[h].pw_beats++;
          if (mst_req.w.last) void'(pw_order.pop_front());
        end
      end

      // B at the pins (through the adapter's B register, bq) and at the cache
      b_port_beat = 0;
      if (bq.size() != 0) begin
        rbeat_t hd;
        hd = bq[0];
        if (hd.h < 0 || !t.exists(
            hd.h
          ) || t[hd.h].late || t[hd.h].orphan || t[hd.h].cache_done) begin
          void'(bq.pop_front());
          if (hd.h >= 0 && t.exists(hd.h)) begin
            t[hd.h].port_done = 1;
            if (t[hd.h].late) n_late++;
          end
        end else if (cache_b_hs && slv_rsp.b.id == t[hd.h].cid) begin
          b_port_beat = 1;
          if (slv_rsp.b.resp != hd.resp)
            fail($sformatf("B of ID %0d not passed to the cache", slv_rsp.b.id));
          if (slv_rsp.b.resp[1]) begin
            expect_ev(ERR_SRC_AXI_WRITE, 0, t[hd.h].pid, 0, t[hd.h].addr, 7'h07, {
                      4'b0, t[hd.h].force_resp != 0, slv_rsp.b.resp}, 0, 0, cycle + ErrDeadline);
          end
          void'(bq.pop_front());
          t[hd.h].cache_done = 1;
          t[hd.h].port_done = 1;
        end
      end
      if (port_b_hs) begin
        rbeat_t nb;
        nb.h = b_wait;
        nb.data = '0;
        nb.resp = (b_wait >= 0 && t[b_wait].force_resp != 0) ? t[b_wait].force_resp :
                                                               mst_rsp.b.resp;
        nb.last = 1;
        bq.push_back(nb);
        if (b_wait < 0) begin
          expect_ev(ERR_SRC_AXI_WRITE, 0, mst_rsp.b.id, 1, 0, 7'h08, 7'h08, 0, stray_optional,
                    cycle + ErrDeadline);
        end else begin
          wr_pin[t[b_wait].pid] = -1;
        end
      end
      if (cache_b_hs) begin
        int h;
        logic [3:0] id;
        id = slv_rsp.b.id;
        h = wr_live[id];
        if (h < 0) begin
          fail($sformatf("B of ID %0d with no write outstanding", id));
        end else if (b_port_beat) begin
          // checked above
        end else if (!t[h].late && !t[h].refused) begin
          fail($sformatf("completion B of ID %0d without a timeout", id));
        end else begin
          if (slv_rsp.b.resp != AXI_RESP_SLVERR) fail("completion B is not SLVERR");
          if (t[h].cw_beats != int'(t[h].len) + 1)
            fail($sformatf("completion B of ID %0d before its last W beat", id));
          t[h].cache_done = 1;
        end
        if (h >= 0 && t[h].cache_done) wr_live[id] = -1;
      end

      // Software release of quarantined pin IDs (the pulse of this cycle)
      for (int p = 0; p < Ids; p++) begin
        if (ctrl.quar_release[p]) begin
          if (rd_pin[p] >= 0 && t[rd_pin[p]].late && r_wait != rd_pin[p] && !in_reg(
              rd_pin[p], 0
            )) begin
            t[rd_pin[p]].port_done = 1;
            rd_pin[p] = -1;
          end
        end
      end

      // Counters of the specification, and the end of each transaction
      foreach (t[h]) begin
        bit prog;
        bit waiting;
        prog = t[h].is_wr ? wr_prog.exists(h) : rd_prog.exists(h);
        waiting = waiting_at.exists(h) && waiting_at[h];
        if (prog) t[h].cnt = 1;
        else if (!waiting && !t[h].late) t[h].cnt++;
      end
      foreach (t[h]) begin
        if (t[h].cache_done && t[h].port_done &&
            (!t[h].is_wr || t[h].absorbed || t[h].refused ||
             t[h].pw_beats == int'(t[h].len) + 1)) begin
          t.delete(h);
        end
      end

      // Events
      if (ev.uncorrected || ev.corrected || ev.fatal) begin
        int found;
        found = -1;
        for (int j = 0; j < exp_events.size(); j++) begin
          if (found < 0 && exp_events[j].src == ev.src &&
              (exp_events[j].any_id || exp_events[j].id == ev.id) &&
              (exp_events[j].any_addr || exp_events[j].addr == ev.addr) &&
              (exp_events[j].fatal == ev.fatal) &&
              ((ev.syndrome & exp_events[j].syn_mask) == exp_events[j].syndrome)) begin
            found = j;
          end
        end
        if (found < 0) begin
          fail($sformatf(
               "unexpected event src %0d id %0d addr %h syndrome %h fatal %0d",
               ev.src,
               ev.id,
               ev.addr,
               ev.syndrome,
               ev.fatal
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
        if (!ev.uncorrected || ev.corrected || ev.master != !HasWrite)
          fail("event class or master wrong");
      end
      r_valid_prev = mst_rsp.r_valid;
      // Reports wait while the core reset holds the collector.
      if (!core_rst_n) begin
        foreach (exp_events[j]) exp_events[j].deadline++;
      end
      foreach (exp_events[j]) begin
        if (cycle > exp_events[j].deadline + 100) begin
          if (!exp_events[j].optional)
            fail($sformatf(
                 "expected event src %0d id %0d addr %h never came",
                 exp_events[j].src,
                 exp_events[j].id,
                 exp_events[j].addr
                 ));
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
    bit pend;
    pend = 0;
    foreach (exp_events[j]) if (!exp_events[j].optional) pend = 1;
    return (t.size() == 0) && (rq.size() == 0) && (bq.size() == 0) && !slv_req.ar_valid && !slv_req.aw_valid &&
           (mw_queue.size() == 0) && !pend && (rr_queue.size() == 0) && (b_queue.size() == 0);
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
      foreach (t[h]) begin
        $display(
          "  %s cid %0d pid %0d: acc %0d late %0d orphan %0d cache_done %0d port_done %0d w %0d/%0d len %0d",
          t[h].is_wr ? "write" : "read", t[h].cid, t[h].pid, t[h].port_acc, t[h].late, t[h].orphan,
          t[h].cache_done, t[h].port_done, t[h].cw_beats, t[h].pw_beats, t[h].len);
      end
      $display("  ar %0d aw %0d mw %0d ev %0d rr %0d b %0d wr %0d", slv_req.ar_valid,
               slv_req.aw_valid, mw_queue.size(), exp_events.size(), rr_queue.size(),
               b_queue.size(), wr_queue.size());
    end
    wait_cycles(5);
    exp_events.delete();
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

  // One cycle of a release pulse from the registers.
  task automatic pulse_iso_release();
    @(negedge clk);
    iso_release = 1'b1;
    @(negedge clk);
    iso_release = 1'b0;
  endtask

  task automatic pulse_quar_release(logic [15:0] ids);
    @(negedge clk);
    quar_release = ids;
    @(negedge clk);
    quar_release = '0;
  endtask

  // Waits until the offered AR (or AW) is taken; fails after n cycles.
  task automatic wait_taken(bit is_wr, int unsigned n, string what);
    int unsigned k;
    k = 0;
    @(posedge clk);
    while ((is_wr ? (slv_req.aw_valid || aw_directed.size() != 0) :
                    (slv_req.ar_valid || ar_directed.size() != 0)) && k < n) begin
      @(posedge clk);
      k++;
    end
    if (k >= n) fail($sformatf("%s: the request was not taken within %0d cycles", what, n));
  endtask

  // A core reset of the cache side for n cycles (the adapter stays out of reset).
  task automatic core_reset(int unsigned n);
    // The cache side stops offering first (its valid flops reset at once in the design).
    @(negedge clk);
    cache_in_reset = 1;
    @(negedge clk);
    core_rst_n = 1'b0;
    // From this change of core_run_i on, the adapter samples the cache side masked.
    cache_junk = 1;
    if (cycle >= dbg_from && cycle < dbg_to) $display("%0d core reset (%0d cycles)", cycle, n);
    model_core_reset();
    wait_cycles(n);
    @(negedge clk);
    cache_junk = 0;
    // The driver may still give random bits at this edge: one more edge clears the request.
    repeat (2) @(negedge clk);
    core_rst_n = 1'b1;
    cache_in_reset = 0;
  endtask

  initial begin
    int unsigned late_before;
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    core_rst_n = 1'b0;
    cache_in_reset = 0;
    next_h = 0;
    limit = 16'd12;
    hs_limit = 16'd0;
    iso_release = 1'b0;
    quar_release = '0;
    late_clear = 1'b0;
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
    force_gap = 0;
    burst_delta = 0;
    mw_beat = 0;
    pw_beat = 0;
    n_timeouts = 0;
    n_boundary = 0;
    n_reads = 0;
    n_writes = 0;
    n_pads = 0;
    n_refused = 0;
    n_cuts = 0;
    stray_optional = 0;
    wait_cycles(5);
    rst_n = 1'b1;
    core_rst_n = 1'b1;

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
    // A cache that takes its beats rarely: beats wait in the R and B registers past the limit
    // and must hold the counters
    rready_pct = 5;
    bready_pct = 5;
    wait_cycles(RandomCycles / 10);
    rready_pct = 40;
    bready_pct = 50;
    // Power-on reset in the middle of traffic
    @(negedge clk);
    rst_n = 1'b0;
    core_rst_n = 1'b0;
    rr_queue.delete();
    wr_queue.delete();
    b_queue.delete();
    pw_beat = 0;
    mw_queue.delete();
    mw_beat = 0;
    wait_cycles(3);
    @(negedge clk);
    rst_n = 1'b1;
    core_rst_n = 1'b1;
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

    // Core resets of the cache side with traffic in flight: open writes are padded and logged
    // (fatal), responses are absorbed, the pins see every burst complete. Slow responses keep
    // bursts open.
    long_gap = 30;
    wvalid_pct = 30;
    for (int k = 0; k < 20; k++) begin
      gen_reads = 1;
      gen_writes = 1;
      wait_cycles($urandom_range(300) + 20);
      core_reset($urandom_range(6) + 2);
    end
    wvalid_pct = 80;
    wait_cycles(200);
    drain("core reset");
    if (HasWrite && n_cuts == 0) fail("no write burst open at a core reset");
    limit = 16'd12;
    long_gap = 40;
    err_pct = 0;

    // The same-cycle case, swept: one read at a time, its beat offered around the limit
    begin
      int unsigned b0;
      b0 = n_boundary;
      // A gap of limit + 1 from the address handshake at the pins offers the beat with the
      // counter at the limit or one below it (the AR handshake and the counter's restart).
      for (int unsigned g = 0; g < 4; g++) begin
        force_gap = limit - 1 + g;
        for (int unsigned k = 0; k < ((g == 2) ? 48 : 6); k++) begin
          ar_directed.push_back(make_ax(4'(k), 32'h8000_0100 + 32'(k * 32), 8'(k % 3)));
          drain("same-cycle sweep");
        end
      end
      force_gap = 0;
      if (n_boundary - b0 < 6) fail("the sweep did not offer a beat in the cycle of the limit");
    end

    // Injection: SLVERR on the next read, DECERR on the next write, missing responses
    @(negedge clk);
    inj_mode = AXI_INJ_SLVERR;
    ar_directed.push_back(make_ax(4'd9, 32'h8000_1000, 8'd3));
    wait (inj_taken);
    @(negedge clk);
    inj_mode = AXI_INJ_NONE;
    drain("inject SLVERR");
    @(negedge clk);
    inj_mode = AXI_INJ_DECERR;
    if (HasWrite) aw_directed.push_back(make_ax(4'd10, 32'h8000_2000, 8'd1));
    else ar_directed.push_back(make_ax(4'd10, 32'h8000_2000, 8'd1));
    wait (inj_taken);
    @(negedge clk);
    inj_mode = AXI_INJ_NONE;
    drain("inject DECERR");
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

    // Read bursts one beat short (RLAST early) and one beat long: the cache gets len + 1 beats,
    // RLAST on the last, SLVERR on the beat where the port's RLAST disagrees, and one entry
    for (int k = 0; k < 6; k++) begin
      burst_delta = (k % 2 == 0) ? -1 : 1;
      ar_directed.push_back(make_ax(4'(k), 32'h8000_0400 + 32'(k * 64), 8'(1 + k % 3)));
      drain("burst length");
    end
    burst_delta = 0;

    // A response that does not come quarantines its pin ID; the cache ID goes on under another
    // pin ID; software releases both and the late responses are then strays.
    resp_hold = 1;
    ar_directed.push_back(make_ax(4'd14, 32'h8000_5000, 8'd0));
    wait_cycles(40);
    if (status.quar != 16'h4000) fail($sformatf("QUAR %h, not pin ID 14", status.quar));
    ar_directed.push_back(make_ax(4'd14, 32'h8000_6000, 8'd0));
    wait_taken(0, 10, "a read of the cache ID of a quarantined pin ID");
    wait_cycles(40);
    if (status.quar[14] != 1'b1 || $countones(status.quar) != 2)
      fail($sformatf("QUAR %h after two lost responses", status.quar));
    stray_optional = 1;
    pulse_quar_release(status.quar);
    wait_cycles(3);
    if (status.quar != 0) fail($sformatf("QUAR %h after the release", status.quar));
    resp_hold = 0;
    wait_cycles(60);
    drain("quarantine");
    stray_optional = 0;

    // An address the port does not accept: isolation, refused requests, release, the late
    // response counted
    late_before = status.late;
    n_late = 0;
    hs_limit = 16'd20;
    arready_pct = 0;
    ar_directed.push_back(make_ax(4'd3, 32'h8000_7000, 8'd1));
    wait_cycles(40);
    if (!status.iso) fail("not isolated after an AR not accepted");
    if (!status.held) fail("HELD not shown for the AR still presented");
    for (int k = 0; k < 3; k++) begin
      ar_directed.push_back(make_ax(4'(4 + k), 32'h8000_8000 + 32'(k * 64), 8'(k)));
      wait_taken(0, 4, "a read to an isolated port");
      wait_cycles(30);
    end
    pulse_iso_release();
    arready_pct = 70;
    wait_cycles(100);
    drain("isolation, read");
    if (status.late != late_before + n_late || n_late != 1)
      fail($sformatf("LATE %0d, expected %0d", status.late, late_before + n_late));
    if (HasWrite) begin
      awready_pct = 0;
      aw_directed.push_back(make_ax(4'd3, 32'h8000_9000, 8'd1));
      wait_cycles(40);
      if (!status.iso) fail("not isolated after an AW not accepted");
      aw_directed.push_back(make_ax(4'd5, 32'h8000_A000, 8'd2));
      wait_taken(1, 4, "a write to an isolated port");
      wait_cycles(30);
      pulse_iso_release();
      awready_pct = 70;
      wait_cycles(100);
      drain("isolation, AW");
      // A W channel that stops accepting
      wready_pct = 0;
      aw_directed.push_back(make_ax(4'd6, 32'h8000_B000, 8'd3));
      wait_cycles(60);
      if (!status.iso) fail("not isolated after a W beat not accepted");
      pulse_iso_release();
      wready_pct = 85;
      wait_cycles(100);
      drain("isolation, W");
    end
    hs_limit = 16'd0;
    @(negedge clk);
    late_clear = 1'b1;
    @(negedge clk);
    late_clear = 1'b0;
    @(posedge clk);
    if (status.late != 0) fail("LATE not cleared");

    $display("reads %0d writes %0d timeouts %0d boundary beats %0d pad beats %0d refused %0d",
             n_reads, n_writes, n_timeouts, n_boundary, n_pads, n_refused);
    $display("write bursts cut by a core reset %0d", n_cuts);
    if (n_timeouts < 50 || n_boundary < 20 || (HasWrite && n_pads < 1) || n_refused < 3)
      fail("too few timeouts, boundary beats, pads or refusals");
    if (errors == 0) begin
      $display("PASS %s", Name);
    end else begin
      $display("FAIL %s (%0d errors)", Name, errors);
    end
    $finish;
  end

  // The whole run is bounded.
  initial begin
    #(10 * 600000);
    $display("FAIL %s (time-out)", Name);
    $finish;
  end

endmodule
