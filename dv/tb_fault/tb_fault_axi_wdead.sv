// tb_fault_axi_wdead: directed test of the data master's AXI adapter (ib_axi_timeout) with a W
// channel that stops accepting under a write burst, written from doc/fault.rst ("AXI master
// adapters", rules 3, 6, 7, 8 and 12).
//
// Phase 1: the port takes a write's AW and then holds WREADY low. The burst expires at
// AXI_HS_TMO (timeout event with syndrome bits 5 and 6, one SLVERR B, AXI_ISO set and HELD).
// Every write after it is refused at once (its W beats taken, one SLVERR B, the refusal logged
// with syndrome bit 4, no AW at the pins) and so is a read, although the expired burst's
// padding is still owed to the dead W channel. When the port takes W again, the expired burst
// gets exactly AxLEN + 1 beats (the padded ones with WSTRB = 0), its late B is dropped and
// counted, and after the release a write and a read complete normally.
// Phase 2: a write taken behind the dead burst before the isolation waits for its response
// limit (its beats cannot pass the padding at the pins), then a refusal behind it is answered.
// Phase 3: a core reset while the expired burst's padding is owed: the writes after the reset
// are refused and answered at once.
// Prints PASS tb_fault_axi_wdead or FAIL tb_fault_axi_wdead as its last line.
module tb_fault_axi_wdead;
  import ib_pkg::*;
  import ib_if_pkg::*;
  import ib_fault_pkg::*;

  `include "ib_axi_typedef.svh"
  `IB_AXI_TYPEDEF(axi, 32, 64, 4)

  localparam ib_cfg_t Cfg = IbCfgFtl;
  localparam int unsigned HsLimit = 80;
  localparam int unsigned RspLimit = 300;
  // A refused request is answered "at once": this bench allows 16 cycles per handshake.
  localparam int unsigned Answer = 16;

  logic            clk;
  logic            rst_n;
  logic            core_rst_n;
  longint unsigned cycle;
  int unsigned     errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string msg);
    errors++;
    if (errors <= 30) $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  // ---------------------------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------------------------
  axi_req_t        slv_req;
  axi_rsp_t        slv_rsp;
  axi_req_t        mst_req;
  axi_rsp_t        mst_rsp;
  logic [15:0]     limit;
  logic [15:0]     hs_limit;
  ib_err_event_t   ev;
  axi_mst_ctrl_t   ctrl;
  axi_mst_status_t status;
  logic            iso_release;
  logic            inj_taken;

  assign ctrl = '{
      hs_limit: hs_limit,
      iso_release: iso_release,
      quar_release: '0,
      late_clear: 0
    };

  ib_axi_timeout #(
    .Cfg     (Cfg),
    .req_t   (axi_req_t),
    .rsp_t   (axi_rsp_t),
    .ax_t    (axi_ax_t),
    .w_t     (axi_w_t),
    .r_t     (axi_r_t),
    .b_t     (axi_b_t),
    .HasWrite(1'b1),
    .Master  (1'b0)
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
    .inj_mode_i (AXI_INJ_NONE),
    .inj_taken_o(inj_taken),
    .event_o    (ev)
  );

  // ---------------------------------------------------------------------------------------------
  // Cache side: AWs and ARs offered in order, W beats in AW order (all at once), B and R taken
  // at once. cache_in_reset drops every offer (the cache's own core reset).
  // ---------------------------------------------------------------------------------------------
  axi_ax_t     aw_todo[$];
  int unsigned w_todo[$];      // beats of each write, in AW order
  int unsigned w_beat;
  axi_ax_t     ar_todo[$];
  bit          cache_in_reset;
  // What the cache received: per cache ID, the B count and the last B's response and cycle.
  int unsigned     b_count[16];
  logic [1:0]      b_resp[16];
  longint unsigned b_cycle[16];
  int unsigned     r_beats[16];
  int unsigned     r_errs[16];
  int unsigned     r_lasts[16];
  longint unsigned aw_taken_cycle;
  longint unsigned w_last_cycle;

  always @(negedge clk) begin
    slv_req.b_ready = 1'b1;
    slv_req.r_ready = 1'b1;
    slv_req.aw_valid = !cache_in_reset && (aw_todo.size() != 0);
    slv_req.aw = (aw_todo.size() != 0) ? aw_todo[0] : '0;
    slv_req.ar_valid = !cache_in_reset && (ar_todo.size() != 0);
    slv_req.ar = (ar_todo.size() != 0) ? ar_todo[0] : '0;
    slv_req.w_valid = !cache_in_reset && (w_todo.size() != 0);
    slv_req.w = '0;
    if (w_todo.size() != 0) begin
      slv_req.w.data = {32'hCAFE_0000 | 32'(w_beat), 32'h0};
      slv_req.w.strb = '1;
      slv_req.w.last = (w_beat + 1 == w_todo[0]);
    end
  end

  always @(posedge clk) begin
    if (rst_n && core_rst_n && !cache_in_reset) begin
      if (slv_req.aw_valid && slv_rsp.aw_ready) begin
        void'(aw_todo.pop_front());
        aw_taken_cycle = cycle;
      end
      if (slv_req.ar_valid && slv_rsp.ar_ready) void'(ar_todo.pop_front());
      if (slv_req.w_valid && slv_rsp.w_ready) begin
        if (slv_req.w.last) begin
          void'(w_todo.pop_front());
          w_beat = 0;
          w_last_cycle = cycle;
        end else begin
          w_beat++;
        end
      end
      if (slv_rsp.b_valid) begin
        b_count[slv_rsp.b.id]++;
        b_resp[slv_rsp.b.id] = slv_rsp.b.resp;
        b_cycle[slv_rsp.b.id] = cycle;
      end
      if (slv_rsp.r_valid) begin
        r_beats[slv_rsp.r.id]++;
        if (slv_rsp.r.resp[1]) r_errs[slv_rsp.r.id]++;
        if (slv_rsp.r.last) r_lasts[slv_rsp.r.id]++;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Port side: AWREADY and WREADY switched by the test, ARREADY high. Each W burst is matched
  // with its AW in AW order (AxLEN + 1 beats, WLAST on the last only); a B answers each
  // complete write and len + 1 R beats each read, one a cycle.
  // ---------------------------------------------------------------------------------------------
  bit          aw_rdy;
  bit          w_rdy;
  axi_ax_t     pin_aw[$];     // AWs taken at the pins, W beats not yet all seen
  axi_w_t      pin_w[$];      // W beats taken at the pins, not yet matched
  logic [3:0]  b_due[$];
  axi_ax_t     r_due[$];
  int unsigned r_beat;
  int unsigned n_pin_aw;
  int unsigned n_pin_ar;
  int unsigned n_pin_w;
  int unsigned n_pad_beats;   // WSTRB = 0 beats at the pins
  int unsigned burst_beats;   // beats of pin_aw[0] matched so far

  always @(negedge clk) begin
    mst_rsp.aw_ready = aw_rdy;
    mst_rsp.w_ready = w_rdy;
    mst_rsp.ar_ready = 1'b1;
    mst_rsp.b_valid = (b_due.size() != 0);
    mst_rsp.b = '0;
    if (b_due.size() != 0) mst_rsp.b.id = b_due[0];
    mst_rsp.r_valid = (r_due.size() != 0);
    mst_rsp.r = '0;
    if (r_due.size() != 0) begin
      mst_rsp.r.id = r_due[0].id;
      mst_rsp.r.last = (r_beat == 32'(r_due[0].len));
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (mst_req.aw_valid && mst_rsp.aw_ready) begin
        pin_aw.push_back(mst_req.aw);
        n_pin_aw++;
      end
      if (mst_req.w_valid && mst_rsp.w_ready) begin
        pin_w.push_back(mst_req.w);
        n_pin_w++;
        if (mst_req.w.strb == '0) n_pad_beats++;
      end
      if (mst_req.ar_valid && mst_rsp.ar_ready) begin
        r_due.push_back(mst_req.ar);
        n_pin_ar++;
      end
      if (mst_req.b_ready && mst_rsp.b_valid) void'(b_due.pop_front());
      if (mst_req.r_ready && mst_rsp.r_valid) begin
        if (mst_rsp.r.last) begin
          void'(r_due.pop_front());
          r_beat = 0;
        end else begin
          r_beat++;
        end
      end
      while (pin_aw.size() != 0 && pin_w.size() != 0) begin
        axi_w_t beat;
        beat = pin_w.pop_front();
        if (beat.last != (burst_beats == 32'(pin_aw[0].len)))
          fail($sformatf(
               "W beat %0d of the AW of ID %0d (AxLEN %0d) has WLAST %0d",
               burst_beats,
               pin_aw[0].id,
               pin_aw[0].len,
               beat.last
               ));
        if (beat.last) begin
          b_due.push_back(pin_aw[0].id);
          void'(pin_aw.pop_front());
          burst_beats = 0;
        end else begin
          burst_beats++;
        end
      end
    end
  end

  // Events of the adapter, as they leave it.
  ib_err_event_t evq[$];

  always @(posedge clk) begin
    if (rst_n && (ev.uncorrected || ev.fatal || ev.corrected)) evq.push_back(ev);
  end

  // ---------------------------------------------------------------------------------------------
  // Steps
  // ---------------------------------------------------------------------------------------------
  function automatic axi_ax_t make_ax(logic [3:0] id, logic [31:0] addr, logic [7:0] len);
    axi_ax_t ax;
    ax = '0;
    ax.id = id;
    ax.addr = addr;
    ax.len = len;
    ax.size = 3'd3;
    ax.burst = 2'b01;
    return ax;
  endfunction

  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  // The cache offers a write; its B must come within bound cycles, with resp.
  task automatic write_expect(logic [3:0] id, logic [31:0] addr, logic [7:0] len, logic [1:0] resp,
                              int unsigned bound, string what);
    int unsigned n_before;
    int unsigned k;
    n_before = b_count[id];
    @(negedge clk);
    aw_todo.push_back(make_ax(id, addr, len));
    w_todo.push_back(32'(len) + 1);
    k = 0;
    while (b_count[id] == n_before && k < bound) begin
      @(posedge clk);
      k++;
    end
    #1;
    if (b_count[id] == n_before) begin
      fail($sformatf(
           "%s: no B within %0d cycles (AW %0d, W beats %0d still offered)",
           what,
           bound,
           aw_todo.size(),
           w_todo.size()
           ));
    end else begin
      if (b_count[id] != n_before + 1) fail($sformatf("%s: %0d B", what, b_count[id] - n_before));
      if (b_resp[id] != resp) fail($sformatf("%s: BRESP %0d, not %0d", what, b_resp[id], resp));
    end
  endtask

  task automatic read_expect(logic [3:0] id, logic [31:0] addr, logic [7:0] len, bit err,
                             int unsigned bound, string what);
    int unsigned n_before;
    int unsigned errs_before;
    int unsigned k;
    n_before = r_lasts[id];
    errs_before = r_errs[id];
    @(negedge clk);
    ar_todo.push_back(make_ax(id, addr, len));
    k = 0;
    while (r_lasts[id] == n_before && k < bound) begin
      @(posedge clk);
      k++;
    end
    #1;
    if (r_lasts[id] == n_before) fail($sformatf("%s: no RLAST within %0d cycles", what, bound));
    else if ((r_errs[id] - errs_before) != (err ? 32'(len) + 1 : 0))
      fail($sformatf("%s: %0d SLVERR beats", what, r_errs[id] - errs_before));
  endtask

  // One event of src with these syndrome bits set and this address must have left the adapter;
  // it is removed from the queue.
  task automatic expect_event(ib_err_src_e src, logic [6:0] syn_set, logic [31:0] addr,
                              string what);
    for (int i = 0; i < evq.size(); i++) begin
      if (evq[i].src == src && (evq[i].syndrome & syn_set) == syn_set && evq[i].addr == addr) begin
        evq.delete(i);
        return;
      end
    end
    fail($sformatf(
         "%s: no event of source %0d, syndrome bits %b, address %h", what, src, syn_set, addr));
  endtask

  localparam logic [6:0] SynTmoW = 7'((1 << AxiSynWrite) | (1 << AxiSynWChan));
  localparam logic [6:0] SynRefused = 7'((1 << AxiSynNoAddr) | 2);

  task automatic release_iso();
    @(negedge clk);
    iso_release = 1'b1;
    @(negedge clk);
    iso_release = 1'b0;
  endtask

  // Port back: W taken again; every burst at the pins completes, its late B is dropped.
  task automatic port_back(int unsigned pads_min, int unsigned late_add, string what);
    int unsigned late_before;
    int unsigned pads_before;
    late_before = status.late;
    pads_before = n_pad_beats;
    w_rdy = 1;
    wait_cycles(60);
    if (pin_aw.size() != 0 || pin_w.size() != 0)
      fail($sformatf("%s: W beats and AWs at the pins do not match up", what));
    if (n_pad_beats - pads_before < pads_min)
      fail($sformatf(
           "%s: %0d padding beats, expected at least %0d", what, n_pad_beats - pads_before, pads_min
           ));
    if (status.late != late_before + late_add)
      fail($sformatf("%s: LATE %0d, expected %0d", what, status.late, late_before + late_add));
    release_iso();
    wait_cycles(4);
    if (status.iso || status.held || status.quar != 0)
      fail(
        $sformatf(
        "%s: ISO %0d HELD %0d QUAR %h after the release", what, status.iso, status.held, status.quar
        ));
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    core_rst_n = 1'b0;
    cache_in_reset = 0;
    w_beat = 0;
    limit = 16'(RspLimit);
    hs_limit = 16'(HsLimit);
    iso_release = 1'b0;
    aw_rdy = 1;
    w_rdy = 1;
    for (int i = 0; i < 16; i++) begin
      b_count[i] = 0;
      r_beats[i] = 0;
      r_errs[i] = 0;
      r_lasts[i] = 0;
    end
    wait_cycles(5);
    rst_n = 1'b1;
    core_rst_n = 1'b1;
    wait_cycles(5);
    write_expect(4'd4, 32'h8000_0040, 8'd3, AXI_RESP_OKAY, 100, "a write, port alive");
    wait_cycles(10);

    // Phase 1: the write-back's AW is taken, then WREADY stays low
    w_rdy = 0;
    write_expect(4'd2, 32'h8010_7100, 8'd3, AXI_RESP_SLVERR, HsLimit + 30,
                 "the write-back under a dead W channel");
    wait_cycles(4);
    expect_event(ERR_SRC_AXI_TIMEOUT, SynTmoW, 32'h8010_7100, "the W beat's timeout");
    if (!status.iso || !status.held)
      fail($sformatf("ISO %0d HELD %0d after a W beat not accepted", status.iso, status.held));
    wait_cycles(150);
    write_expect(4'd5, 32'hC010_0700, 8'd0, AXI_RESP_SLVERR, 3 * Answer,
                 "a store refused behind the expired burst");
    wait_cycles(4);
    expect_event(ERR_SRC_AXI_WRITE, SynRefused, 32'hC010_0700, "the refused store's report");
    read_expect(4'd1, 32'hC010_0700, 8'd0, 1, 2 * Answer, "a load refused while isolated");
    write_expect(4'd5, 32'hC010_0708, 8'd3, AXI_RESP_SLVERR, 6 * Answer, "a refused burst");
    write_expect(4'd6, 32'hC010_0710, 8'd0, AXI_RESP_SLVERR, 3 * Answer, "a third refusal");
    if (n_pin_aw != 2) fail($sformatf("%0d AWs at the pins, not 2", n_pin_aw));
    if (!mst_req.w_valid) fail("the W beat of the expired burst is no longer presented");
    port_back(2, 1, "phase 1");
    write_expect(4'd4, 32'h8000_0080, 8'd1, AXI_RESP_OKAY, 100, "a write after the release");
    read_expect(4'd1, 32'h8000_0080, 8'd3, 0, 100, "a read after the release");
    evq.delete();

    // Phase 2: a second write taken behind the dead burst before the isolation
    w_rdy = 0;
    @(negedge clk);
    aw_todo.push_back(make_ax(4'd2, 32'h8010_7200, 8'd3));
    w_todo.push_back(4);
    aw_todo.push_back(make_ax(4'd3, 32'h8010_7300, 8'd1));
    w_todo.push_back(2);
    wait_cycles(HsLimit + 30);
    if (b_count[2] != 2 || b_resp[2] != AXI_RESP_SLVERR) fail("phase 2: the first burst's B");
    if (!status.iso) fail("phase 2: not isolated");
    write_expect(4'd7, 32'hC010_0720, 8'd0, AXI_RESP_SLVERR, RspLimit + 3 * Answer,
                 "a refusal behind a write waiting for its response limit");
    if (b_count[3] != 1 || b_resp[3] != AXI_RESP_SLVERR || b_cycle[3] > b_cycle[7])
      fail("phase 2: the write behind the dead burst was not completed first with SLVERR");
    port_back(4, 2, "phase 2");
    evq.delete();

    // Phase 3: a core reset while the expired burst's padding is owed to a dead W channel
    w_rdy = 0;
    write_expect(4'd2, 32'h8010_7400, 8'd3, AXI_RESP_SLVERR, HsLimit + 30,
                 "phase 3: the burst under a dead W channel");
    @(negedge clk);
    cache_in_reset = 1;
    @(negedge clk);
    core_rst_n = 1'b0;
    aw_todo.delete();
    w_todo.delete();
    w_beat = 0;
    wait_cycles(6);
    @(negedge clk);
    core_rst_n = 1'b1;
    cache_in_reset = 0;
    wait_cycles(4);
    write_expect(4'd5, 32'hC010_0740, 8'd0, AXI_RESP_SLVERR, 3 * Answer,
                 "phase 3: a store refused after the core reset");
    write_expect(4'd2, 32'hC010_0748, 8'd1, AXI_RESP_SLVERR, 4 * Answer,
                 "phase 3: a second refusal after the core reset");
    read_expect(4'd1, 32'h8000_0100, 8'd3, 1, 3 * Answer, "phase 3: a load refused");
    port_back(2, 1, "phase 3");
    write_expect(4'd4, 32'h8000_00C0, 8'd3, AXI_RESP_OKAY, 100, "phase 3: a write afterwards");

    $display("cycle %0d: AWs at the pins %0d, W beats %0d (padding %0d), ARs %0d", cycle, n_pin_aw,
             n_pin_w, n_pad_beats, n_pin_ar);
    if (errors == 0) $display("PASS tb_fault_axi_wdead");
    else $display("FAIL tb_fault_axi_wdead (%0d errors)", errors);
    $finish;
  end

  // The whole run is bounded.
  initial begin
    #(10 * 20000);
    $display("FAIL tb_fault_axi_wdead (time-out)");
    $finish;
  end

endmodule
