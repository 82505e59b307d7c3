// ib_axi_master_agent: AXI4 master on the DUT's slave port (host loads and DMA).
//
// One thread steps the five channels each cycle: AW, W and AR with random valid gaps, B and R
// with random ready back-pressure; W data may run ahead of its address, as AXI4 allows.
// Responses are matched to bursts by ID in issue order, and checked: response code against the
// expected one (DECERR outside the TCMs, SLVERR for FIXED or an illegal WRAP length), RLAST on
// the last beat only, and read data where the test knows it. A write that completes OKAY with
// notify_model set is passed word by word to the reference model (ib_model_mem_write). The DMA
// generator keeps up to dma_outstanding random bursts in flight inside a window (at full rate
// with dma_one_bank: single-beat word writes into one DTCM bank only). W beats and
// cycles are counted while a measurement is on. The DMA generator's reads are compared with
// the reference model's memory (ib_model_read_word) byte by byte, except for words that a
// write of this agent or a store of the core may have changed while the read was in flight
// (ib_store_monitor). ARVALID, AWVALID and WVALID drop as soon as reset is asserted, at any
// point of the clock period (the AXI4 specification allows no VALID during reset); at the
// first edge in reset every burst in flight is dropped. An ib_axi_checker checks this agent's
// own side of the port (valid held with a stable payload until ready, legal bursts, no VALID
// at an edge in reset).
typedef class ib_axi_checker;
class ib_axi_master_agent extends ib_agent_base;
  localparam int unsigned OneBankStride = 16;  // bytes between words of one DTCM bank
  virtual ib_axi_if vif;
  int unsigned      data_bytes;

  // Knobs
  int unsigned ready_pct;        // probability of BREADY/RREADY in a cycle (back-pressure on)
  int unsigned valid_gap_pct;    // probability of a cycle without a new valid
  bit          full_rate;        // no valid gaps, ready always high

  // Bursts waiting for their channel, and bursts waiting for their response
  ib_axi_txn aw_q[$];
  ib_axi_txn w_q[$];
  ib_axi_txn ar_q[$];
  ib_axi_txn b_wait[$];
  ib_axi_txn r_wait[$];

  // DMA generator
  bit          dma_on;
  bit [31:0]   dma_base;
  int unsigned dma_bytes;
  int unsigned dma_outstanding;
  int unsigned dma_read_pct;
  int unsigned dma_error_pct;    // bursts that must answer DECERR or SLVERR
  int unsigned dma_partial_pct;  // full-rate bursts: beats with some strobes clear (RMW)
  bit          dma_one_bank;     // full rate: single 32-bit beats, all into DTCM bank 0
  bit [31:0]   dma_fixed_addr;   // full rate, not 0: single 32-bit beats into this word only
  bit [31:0]   dma_fixed_data;   // the data of those beats

  // Number of resets seen
  int unsigned epoch;
  ib_axi_checker chk;
  bit            chk_reported;

  // Read data against the model: the core's stores (set by ib_env), when each word was last
  // written by this agent, and the count of words compared
  ib_store_monitor store_mon;
  realtime         wr_done_time[bit [31:0]];
  longint unsigned model_words_checked;

  // Statistics and measurement
  longint unsigned cycle;
  longint unsigned writes_done;
  longint unsigned reads_done;
  longint unsigned w_beats;
  bit              meas_on;
  bit              meas_started;
  longint unsigned meas_beats;
  longint unsigned meas_first_cycle;
  longint unsigned meas_last_cycle;

  // Errors

  // Channel state of the cycle being driven
  ib_axi_txn   aw_cur;
  bit          aw_valid_now;
  ib_axi_txn   w_cur;
  int unsigned w_beat;
  bit          w_valid_now;
  bit          b_ready_now;
  ib_axi_txn   ar_cur;
  bit          ar_valid_now;
  bit          r_ready_now;

  function new(string name, virtual ib_axi_if vif, ib_tb_cfg cfg);
    super.new(name, cfg);
    chk = new({name, " (own side)"}, cfg.axi_data_bytes, 16, 1'b0);
    chk.attributes = 1'b0;
    chk_reported = 1'b0;
    this.vif = vif;
    data_bytes = cfg.axi_data_bytes;
    ready_pct = 70;
    valid_gap_pct = 20;
    full_rate = 1'b0;
    dma_on = 1'b0;
    dma_base = cfg.dma_base;
    dma_bytes = cfg.dma_bytes;
    dma_outstanding = 4;
    dma_read_pct = 25;
    dma_error_pct = 0;
    dma_partial_pct = 0;
    dma_one_bank = 1'b0;
    dma_fixed_addr = '0;
    dma_fixed_data = '0;
    epoch = 0;
    store_mon = null;
    model_words_checked = 0;
    cycle = 0;
    writes_done = 0;
    reads_done = 0;
    w_beats = 0;
    meas_on = 1'b0;
    meas_started = 1'b0;
    meas_beats = 0;
    meas_first_cycle = 0;
    meas_last_cycle = 0;
    aw_cur = null;
    w_cur = null;
    ar_cur = null;
    w_beat = 0;
    aw_valid_now = 1'b0;
    w_valid_now = 1'b0;
    ar_valid_now = 1'b0;
    b_ready_now = 1'b0;
    r_ready_now = 1'b0;
  endfunction

  function bit no_backpressure();
    return full_rate || !cfg.backpressure;
  endfunction

  function bit gap();
    return !no_backpressure() && ($urandom_range(99) < valid_gap_pct);
  endfunction

  function bit ready_draw();
    return no_backpressure() || ($urandom_range(99) < ready_pct);
  endfunction

  // Response the DUT must give (doc/integration.rst, AXI4 slave into the TCMs).
  function bit [1:0] expected_resp_of(ib_axi_txn t);
    if (t.burst == ib_axi_txn::BurstFixed) return ib_axi_txn::RespSlvErr;
    if (t.burst == ib_axi_txn::BurstWrap && !(t.len inside {8'd1, 8'd3, 8'd7, 8'd15})) begin
      return ib_axi_txn::RespSlvErr;
    end
    for (int unsigned n = 0; n < t.beats(); n++) begin
      if (!cfg.in_tcm(t.beat_addr(n))) return ib_axi_txn::RespDecErr;
    end
    return ib_axi_txn::RespOkay;
  endfunction

  function int unsigned outstanding();
    return b_wait.size() + r_wait.size();
  endfunction

  function bit idle();
    return outstanding() == 0 && aw_q.size() == 0 && w_q.size() == 0 && ar_q.size() == 0;
  endfunction

  // Queues a burst; the caller may wait for t.done.
  function void queue(ib_axi_txn t);
    t.done = 1'b0;
    t.issue_cycle = cycle;
    t.queue_time = $realtime;
    t.resp.delete();
    if (t.write) begin
      if (t.data.size() != t.beats() || t.strb.size() != t.beats()) t.fill_write(0);
      aw_q.push_back(t);
      w_q.push_back(t);
      b_wait.push_back(t);
    end else begin
      t.data.delete();
      if (t.check_data && t.expected.size() != t.beats()) begin
        error($sformatf("%s: %0d expected beats", t.sprint(), t.expected.size()));
      end
      ar_q.push_back(t);
      r_wait.push_back(t);
    end
  endfunction

  task wait_done(ib_axi_txn t);
    while (!t.done) @(vif.mon_cb);
  endtask

  task wait_idle();
    while (!idle()) @(vif.mon_cb);
  endtask

  // Waits until every queued burst has completed, for at most max_cycles; returns 1 if idle.
  task wait_idle_for(longint unsigned max_cycles, output bit ok);
    longint unsigned limit;
    limit = cycle + max_cycles;
    while (!idle() && cycle < limit) @(vif.mon_cb);
    ok = idle();
  endtask

  task run();
    fork
      channel_thread();
      reset_thread();
    join_none
  endtask

  // The valids fall with the asynchronous reset, not at the next clock edge.
  task reset_thread();
    forever begin
      @(negedge vif.rst_ni);
      vif.awvalid = 1'b0;
      vif.wvalid = 1'b0;
      vif.arvalid = 1'b0;
    end
  endtask

  // Reset: every burst in flight is dropped (the waiting callers see it done).
  function void drop_all();
    epoch++;
    foreach (b_wait[i]) b_wait[i].done = 1'b1;
    foreach (r_wait[i]) r_wait[i].done = 1'b1;
    aw_q.delete();
    w_q.delete();
    ar_q.delete();
    b_wait.delete();
    r_wait.delete();
  endfunction

  // One thread for the five channels: at each edge, first the handshakes of the cycle that
  // ended, then the values of the next cycle (driven only when they change). A reset seen at
  // an edge drops every burst and holds every valid and ready low until its release.
  task channel_thread();
    bit in_reset;
    in_reset = 1'b0;
    forever begin
      @(vif.mon_cb);
      cycle++;
      chk.sample(vif);
      if (chk.errors != 0 && !chk_reported) begin
        error(chk.first_error);
        chk_reported = 1'b1;
      end
      if (!vif.mon_cb.rst_ni) begin
        if (!in_reset) drop_all();
        in_reset = 1'b1;
        idle_channels();
        continue;
      end
      in_reset = 1'b0;
      step_aw();
      step_w();
      step_b();
      step_ar();
      step_r();
      step_dma();
    end
  endtask

  // During reset: every valid and ready low.
  function void idle_channels();
    aw_cur = null;
    w_cur = null;
    ar_cur = null;
    w_beat = 0;
    vif.awvalid <= 1'b0;
    vif.wvalid <= 1'b0;
    vif.arvalid <= 1'b0;
    vif.bready <= 1'b0;
    vif.rready <= 1'b0;
    // Constant attributes of every burst: normal, non-exclusive, unprivileged, secure,
    // modifiable (AxCACHE = 0010), no QoS.
    vif.awlock <= 1'b0;
    vif.awcache <= 4'b0010;
    vif.awprot <= 3'b000;
    vif.awqos <= 4'h0;
    vif.arlock <= 1'b0;
    vif.arcache <= 4'b0010;
    vif.arprot <= 3'b000;
    vif.arqos <= 4'h0;
    aw_valid_now = 1'b0;
    w_valid_now = 1'b0;
    ar_valid_now = 1'b0;
    b_ready_now = 1'b0;
    r_ready_now = 1'b0;
  endfunction

  function void step_aw();
    bit fired;
    fired = aw_valid_now && vif.mon_cb.awready;
    if (fired) begin
      aw_valid_now = 1'b0;
      if (meas_on && !meas_started) begin
        meas_started = 1'b1;
        meas_first_cycle = cycle;
      end
    end
    if (aw_valid_now) return;
    if (aw_q.size() > 0 && !gap()) begin
      aw_cur = aw_q.pop_front();
      vif.awid <= aw_cur.id;
      vif.awaddr <= aw_cur.addr;
      vif.awlen <= aw_cur.len;
      vif.awsize <= aw_cur.size;
      vif.awburst <= aw_cur.burst;
      vif.awvalid <= 1'b1;
      aw_valid_now = 1'b1;
    end else if (fired) begin
      vif.awvalid <= 1'b0;
    end
  endfunction

  function void step_w();
    bit was_valid;
    was_valid = w_valid_now;
    if (w_valid_now && vif.mon_cb.wready) begin
      w_valid_now = 1'b0;
      w_beats++;
      if (meas_on) begin
        meas_beats++;
        meas_last_cycle = cycle;
      end
      w_beat++;
      if (w_beat == w_cur.beats()) w_cur = null;
    end
    if (w_cur == null && w_q.size() > 0) begin
      w_cur = w_q.pop_front();
      w_beat = 0;
    end
    if (w_valid_now) return;
    if (w_cur != null && !gap()) begin
      vif.wdata <= w_cur.data[w_beat];
      vif.wstrb <= w_cur.strb[w_beat];
      vif.wlast <= (w_beat == w_cur.beats() - 1);
      vif.wvalid <= 1'b1;
      w_valid_now = 1'b1;
    end else if (was_valid) begin
      vif.wvalid <= 1'b0;
    end
  endfunction

  function void step_b();
    bit ready_next;
    if (b_ready_now && vif.mon_cb.bvalid) handle_b(vif.mon_cb.bid, vif.mon_cb.bresp);
    ready_next = (b_wait.size() > 0) ? ready_draw() : b_ready_now;
    if (ready_next != b_ready_now) vif.bready <= ready_next;
    b_ready_now = ready_next;
  endfunction

  function void handle_b(bit [3:0] id, bit [1:0] resp);
    int found;
    ib_axi_txn t;
    found = -1;
    foreach (b_wait[i]) begin
      if (found < 0 && b_wait[i].id == id) found = i;
    end
    if (found < 0) begin
      error($sformatf("write response with ID %0d and no write outstanding", id));
      return;
    end
    t = b_wait[found];
    b_wait.delete(found);
    t.resp.push_back(resp);
    if (resp != t.expected_resp) begin
      error($sformatf("%s: BRESP %0d, expected %0d", t.sprint(), resp, t.expected_resp));
    end else if (resp == ib_axi_txn::RespOkay && t.notify_model) begin
      notify_write(t);
    end
    t.done = 1'b1;
    t.done_cycle = cycle;
    for (int unsigned n = 0; n < t.beats(); n++) begin
      bit [31:0] beat_base;
      beat_base = t.beat_addr(n) & ~(data_bytes - 1);
      for (int unsigned w = 0; w < data_bytes / 4; w++) wr_done_time[beat_base+4*w] = $realtime;
    end
    writes_done++;
    if (cfg.verbose) $display("[%0t] %s: %s resp %0d", $time, name, t.sprint(), resp);
  endfunction

  // Tells the reference model about each word of a completed write, a word without strobes
  // included: the TCM grants such a beat like any other and snoops it towards the LR
  // reservation, which the model clears for the word's 8-byte block (be = 0 writes nothing).
  function void notify_write(ib_axi_txn t);
    for (int unsigned n = 0; n < t.beats(); n++) begin
      bit [31:0] beat_base;
      beat_base = t.beat_addr(n) & ~(data_bytes - 1);
      for (int unsigned w = 0; w < data_bytes / 4; w++) begin
        bit [3:0] be;
        be = t.strb[n][4*w+:4];
        ib_model_mem_write(beat_base + 4 * w, t.data[n][32*w+:32], {28'b0, be});
      end
    end
  endfunction

  function void step_ar();
    bit fired;
    fired = ar_valid_now && vif.mon_cb.arready;
    if (fired) ar_valid_now = 1'b0;
    if (ar_valid_now) return;
    if (ar_q.size() > 0 && !gap()) begin
      ar_cur = ar_q.pop_front();
      vif.arid <= ar_cur.id;
      vif.araddr <= ar_cur.addr;
      vif.arlen <= ar_cur.len;
      vif.arsize <= ar_cur.size;
      vif.arburst <= ar_cur.burst;
      vif.arvalid <= 1'b1;
      ar_valid_now = 1'b1;
    end else if (fired) begin
      vif.arvalid <= 1'b0;
    end
  endfunction

  function void step_r();
    bit ready_next;
    if (r_ready_now && vif.mon_cb.rvalid) begin
      handle_r(vif.mon_cb.rid, vif.mon_cb.rdata, vif.mon_cb.rresp, vif.mon_cb.rlast);
    end
    ready_next = (r_wait.size() > 0) ? ready_draw() : r_ready_now;
    if (ready_next != r_ready_now) vif.rready <= ready_next;
    r_ready_now = ready_next;
  endfunction

  function void handle_r(bit [3:0] id, bit [63:0] rdata, bit [1:0] resp, bit last);
    int found;
    ib_axi_txn t;
    int unsigned n;
    found = -1;
    foreach (r_wait[i]) begin
      if (found < 0 && r_wait[i].id == id) found = i;
    end
    if (found < 0) begin
      error($sformatf("read data with ID %0d and no read outstanding", id));
      return;
    end
    t = r_wait[found];
    n = t.data.size();
    t.data.push_back(rdata);
    t.resp.push_back(resp);
    if (last != (n == t.beats() - 1)) begin
      error($sformatf("%s: RLAST %0d on beat %0d of %0d", t.sprint(), last, n, t.beats()));
    end
    if (resp != t.expected_resp) begin
      error($sformatf(
            "%s: RRESP %0d on beat %0d, expected %0d", t.sprint(), resp, n, t.expected_resp));
    end else if (t.check_data && resp == ib_axi_txn::RespOkay && n < t.expected.size()) begin
      bit [63:0] mask;
      bit [7:0] lanes;
      lanes = t.beat_lanes(n);
      for (int unsigned b = 0; b < 8; b++) mask[8*b+:8] = {8{lanes[b]}};
      if ((rdata & mask) != (t.expected[n] & mask)) begin
        error($sformatf(
              "%s: beat %0d read 0x%016x, expected 0x%016x (lanes 0x%02x)",
              t.sprint(),
              n,
              rdata & mask,
              t.expected[n] & mask,
              lanes
              ));
      end
    end
    if (t.check_model && resp == ib_axi_txn::RespOkay) check_with_model(t, n, rdata);
    if (n == t.beats() - 1 || last) begin
      r_wait.delete(found);
      t.done = 1'b1;
      t.done_cycle = cycle;
      reads_done++;
      if (cfg.verbose) begin
        $display("[%0t] %s: %s resp %0d data[0] 0x%016x", $time, name, t.sprint(), resp, t.data[0]);
      end
    end
  endfunction

  // Whether a write of this agent covers the word: one in flight, or one completed since the
  // read was queued.
  function bit written_since(bit [31:0] word, realtime since);
    if (wr_done_time.exists(word) && wr_done_time[word] >= since) return 1'b1;
    foreach (b_wait[i]) begin
      for (int unsigned n = 0; n < b_wait[i].beats(); n++) begin
        if ((b_wait[i].beat_addr(n) & ~(data_bytes - 1)) == (word & ~(data_bytes - 1))) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Beat n of read t against the model's memory, in the beat's active lanes.
  function void check_with_model(ib_axi_txn t, int unsigned n, bit [63:0] rdata);
    bit [31:0] beat_base;
    bit [7:0] lanes;
    beat_base = t.beat_addr(n) & ~(data_bytes - 1);
    lanes = t.beat_lanes(n);
    for (int unsigned w = 0; w < data_bytes / 4; w++) begin
      bit [31:0] word;
      bit [31:0] model;
      bit [31:0] mask;
      word = beat_base + 4 * w;
      if (lanes[4*w+:4] == 4'b0) continue;
      if (written_since(word, t.queue_time)) continue;
      if (store_mon != null && store_mon.touched_since(word, t.queue_time)) continue;
      if (ib_model_read_word(word, model) == 0 || ib_model_is_poisoned(word) != 0) continue;
      for (int unsigned b = 0; b < 4; b++) mask[8*b+:8] = {8{lanes[4*w+b]}};
      model_words_checked++;
      if ((rdata[32*w+:32] & mask) != (model & mask)) begin
        error($sformatf(
              "%s: beat %0d word 0x%08x read 0x%08x, the model holds 0x%08x (lanes 0x%0x)",
              t.sprint(),
              n,
              word,
              rdata[32*w+:32] & mask,
              model & mask,
              lanes[4*w+:4]
              ));
      end
    end
  endfunction

  // Continuous DMA: random bursts inside the window while dma_on is set.
  function void step_dma();
    ib_axi_txn t;
    bit is_write;
    if (!dma_on || outstanding() >= dma_outstanding) return;
    t = new(data_bytes);
    is_write = full_rate || ($urandom_range(99) >= dma_read_pct);
    t.random_burst(is_write, dma_base, dma_bytes, full_rate ? 0 : 25, full_rate ? 0 : 15,
                   full_rate ? 0 : 30);
    if (full_rate) begin
      t.len = 8'd15;
      t.addr = dma_base + ($urandom_range(dma_bytes / (16 * data_bytes) - 1, 0)) * 16 *
          data_bytes;
      t.fill_write(dma_partial_pct);
    end
    // One bank: a 32-bit beat at a multiple of OneBankStride bytes is a word of bank 0 with
    // four banks and with two (doc/tcm.rst, Banks and address mapping).
    if (full_rate && dma_one_bank) begin
      t.burst = ib_axi_txn::BurstIncr;
      t.len = 8'd0;
      t.size = 3'd2;
      t.addr = dma_base + $urandom_range(dma_bytes / OneBankStride - 1, 0) * OneBankStride;
      t.fill_write(dma_partial_pct);
    end
    if (full_rate && dma_fixed_addr != 0) begin
      t.burst = ib_axi_txn::BurstIncr;
      t.len = 8'd0;
      t.size = 3'd2;
      t.addr = dma_fixed_addr;
      t.data.delete();
      t.strb.delete();
      t.data.push_back({dma_fixed_data, dma_fixed_data});
      t.strb.push_back(t.beat_lanes(0));
    end
    if (!full_rate && $urandom_range(99) < dma_error_pct) begin
      if ($urandom_range(1) == 0) begin
        t.addr = 32'h3000_0000 + (t.addr & 32'h0000_0f80);  // outside every region
      end else begin
        t.burst = ib_axi_txn::BurstFixed;
      end
      if (t.write) t.fill_write(30);
    end
    t.expected_resp = expected_resp_of(t);
    t.notify_model = t.write;
    t.check_model = !t.write;
    queue(t);
  endfunction
endclass
