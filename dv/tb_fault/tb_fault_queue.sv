// tb_fault_queue: self-checking test of the event queue, the log and the first-event record
// of ib_fault.
//
// Expectations from doc/fault.rst ("Event queue and log"): a burst of four uncorrected events
// from each AXI timeout unit in consecutive cycles is logged whole; every entry has the time
// of its arrival; corrected entries keep to their share of the log and are evicted by
// uncorrected ones; a log full of uncorrected entries drops the next event and counts it per
// class; an uncorrected event replaces a corrected one waiting at its input; under a random
// flood the class counters count every arrival and DROP_CNT every event the log does not hold;
// the first uncorrected or fatal event since the power-on reset stays in FIRST_* across a
// core reset. Prints PASS tb_fault_queue or FAIL tb_fault_queue as its last line.
module tb_fault_queue;
  import ib_pkg::*;
  import ib_if_pkg::*;
  import ib_fault_pkg::*;

  localparam ib_cfg_t Cfg = IbCfgFtl;
  localparam int unsigned Entries = Cfg.FaultLogEntries;
  localparam int unsigned Ext = 14;

  logic clk;
  logic por_n;
  logic rst_n;
  logic wdt_clk;
  logic wdt_rst_n;
  longint unsigned cycle;
  int unsigned errors;

  initial begin
    clk = 1'b0;
    forever #1.176 clk = !clk;
  end

  initial begin
    wdt_clk = 1'b0;
    forever #10 wdt_clk = !wdt_clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  logic                    req_valid;
  ib_sysreg_req_t          req;
  ib_sysreg_rsp_t          rsp;
  ib_err_event_t [Ext-1:0] events;
  ib_retire_t [1:0]        retire;
  logic                    halted;
  logic                    nmi;
  logic                    fault;
  logic                    fatal;
  logic                    safe;
  logic                    rst_req;

  ib_fault #(
    .Cfg(Cfg)
  ) u_dut (
    .clk_i                    (clk),
    .por_rst_ni               (por_n),
    .rst_ni                   (rst_n),
    .core_run_i               (rst_n),
    .wdt_clk_i                (wdt_clk),
    .wdt_rst_ni               (wdt_rst_n),
    .sysreg_req_valid_i       (req_valid),
    .sysreg_req_i             (req),
    .sysreg_rsp_o             (rsp),
    .event_i                  (events),
    .retire_i                 (retire),
    .fetch_enable_i           (1'b1),
    .core_sleep_i             (1'b0),
    .dbg_halted_i             (halted),
    .axi_tmo_i_o              (),
    .axi_tmo_d_o              (),
    .pp_tmo_o                 (),
    .inj_axi_i_o              (),
    .inj_axi_i_taken_i        (1'b0),
    .inj_axi_d_o              (),
    .inj_axi_d_taken_i        (1'b0),
    .inj_pp_o                 (),
    .inj_pp_taken_i           (1'b0),
    .itcm_inject_o            (),
    .itcm_inject_done_i       (1'b0),
    .dtcm_inject_o            (),
    .dtcm_inject_done_i       (1'b0),
    .icache_inject_data_o     (),
    .icache_inject_data_done_i(1'b0),
    .icache_inject_tag_o      (),
    .icache_inject_tag_done_i (1'b0),
    .dcache_inject_data_o     (),
    .dcache_inject_data_done_i(1'b0),
    .dcache_inject_tag_o      (),
    .dcache_inject_tag_done_i (1'b0),
    .scrub_interval_o         (),
    .axi_mst_ctrl_o           (),
    .axi_mst_status_i         ('0),
    .fault_nmi_o              (nmi),
    .fault_o                  (fault),
    .fault_fatal_o            (fatal),
    .safe_state_o             (safe),
    .rst_req_o                (rst_req)
  );

  task automatic fail(string msg);
    errors++;
    if (errors <= 30) $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  // System-register access: request for one cycle, response in the next. req_cycle is the
  // bench's cycle count of the request cycle.
  longint unsigned req_cycle;

  task automatic access (input bit we, input logic [11:0] off, input logic [31:0] wdata,
                         output logic [31:0] rdata, output bit err);
    @(negedge clk);
    req_valid = 1'b1;
    req.we = we;
    req.addr = {4'h2, off};
    req.be = 4'hF;
    req.wdata = wdata;
    req.user = 1'b0;
    req_cycle = cycle;
    @(negedge clk);
    req_valid = 1'b0;
    req = '0;
    rdata = rsp.rdata;
    err = rsp.err;
  endtask

  task automatic wr(logic [11:0] off, logic [31:0] wdata, bit want_err = 0);
    logic [31:0] rdata;
    bit err;
    access (1, off, wdata, rdata, err);
    if (err != want_err) fail($sformatf("write %h: err %0d, expected %0d", off, err, want_err));
  endtask

  task automatic rd(logic [11:0] off, output logic [31:0] rdata);
    bit err;
    access (0, off, 0, rdata, err);
    if (err) fail($sformatf("read %h: err", off));
  endtask

  task automatic rd_check(logic [11:0] off, logic [31:0] want, string what);
    logic [31:0] v;
    rd(off, v);
    if (v !== want) fail($sformatf("%s (%h) reads %h, expected %h", what, off, v, want));
  endtask

  function automatic ib_err_event_t make_event(int unsigned src, int unsigned cls,
                                               logic [31:0] addr);
    ib_err_event_t e;
    e = '0;
    e.corrected = (cls == 1);
    e.uncorrected = (cls == 2);
    e.fatal = (cls == 3);
    e.src = ib_err_src_e'(src);
    e.addr = addr;
    e.syndrome = 7'(addr[6:0] ^ 7'h15);
    e.way = addr[9:8];
    e.id = addr[13:10];
    e.be = addr[17:14];
    e.master = addr[18];
    return e;
  endfunction

  function automatic logic [31:0] info_of(ib_err_event_t e);
    logic [31:0] v;
    v = '0;
    v[31] = 1'b1;
    v[29:28] = e.fatal ? 2'd3 : e.uncorrected ? 2'd2 : 2'd1;
    v[27:24] = e.src;
    v[22:16] = e.syndrome;
    v[15:12] = e.id;
    v[11:8] = e.be;
    v[5:4] = e.way;
    v[0] = e.master;
    return v;
  endfunction

  // Power-on and core reset together, then both released.
  task automatic reset_por();
    @(negedge clk);
    por_n = 1'b0;
    rst_n = 1'b0;
    wdt_rst_n = 1'b0;
    repeat (4) @(posedge wdt_clk);
    @(negedge clk);
    por_n = 1'b1;
    rst_n = 1'b1;
    wdt_rst_n = 1'b1;
    repeat (5) @(negedge clk);
  endtask

  // Core reset alone.
  task automatic reset_core();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);
  endtask

  // Pops every entry of the log; returns how many there were.
  task automatic drain(output int unsigned n);
    logic [31:0] v;
    n = 0;
    forever begin
      rd(RegLogInfo, v);
      if (!v[31]) break;
      wr(RegLogCtrl, 32'h1);
      n++;
    end
  endtask

  // One log entry as read through the registers.
  typedef struct {
    logic [31:0] info;
    logic [31:0] addr;
    logic [31:0] time_stamp;
  } entry_t;

  task automatic pop_entry(output entry_t e);
    rd(RegLogInfo, e.info);
    rd(RegLogAddr, e.addr);
    rd(RegLogTime, e.time_stamp);
    wr(RegLogCtrl, 32'h1);
  endtask

  // TIME minus the bench's cycle count (TIME reads the time of the request cycle).
  longint time_offset;

  task automatic measure_time();
    logic [31:0] t;
    rd(RegTime, t);
    time_offset = longint'(t) - longint'(req_cycle);
  endtask

  initial begin
    ib_err_event_t ev[Ext];
    logic [31:0] v;
    entry_t e;
    int unsigned n;
    longint unsigned sent_cycle;
    bit matched[8];
    int unsigned sent[3];

    errors = 0;
    cycle = 0;
    por_n = 1'b0;
    rst_n = 1'b0;
    wdt_rst_n = 1'b0;
    req_valid = 1'b0;
    req = '0;
    events = '0;
    retire = '0;
    halted = 1'b0;
    reset_por();
    wr(RegNmiEn, 32'h0);
    measure_time();

    // ------------------------------------------------------------ two timeout units, 4 each
    // Inputs 11 and 12 (the AXI timeout units) each give four uncorrected events in four
    // consecutive cycles: all eight are logged with their arrival times, none is dropped.
    @(negedge clk);
    sent_cycle = cycle;
    for (int c = 0; c < 4; c++) begin
      ev[c] = make_event(SrcAxiI, 2, 32'h8000_0000 + 32'(c * 32));
      ev[c+4] = make_event(SrcAxiD, 2, 32'h9000_0000 + 32'(c * 32));
      events[SrcAxiI] = ev[c];
      events[SrcAxiD] = ev[c+4];
      @(negedge clk);
    end
    events = '0;
    repeat (12) @(negedge clk);
    rd_check(RegCntOvf, 32'h0, "burst of two timeout units: CNT_OVF");
    rd_check(RegDropCnt, 32'h0, "burst of two timeout units: DROP_CNT");
    rd_check(RegCntUnc, 32'd8, "burst of two timeout units: CNT_UNC");
    for (int i = 0; i < 8; i++) matched[i] = 0;
    for (int k = 0; k < 8; k++) begin
      int hit;
      pop_entry(e);
      hit = -1;
      for (int i = 0; i < 8; i++) begin
        if (!matched[i] && e.info == info_of(ev[i]) && e.addr == ev[i].addr) hit = i;
      end
      if (hit < 0) begin
        fail($sformatf("burst: entry %h %h matches no sent event", e.info, e.addr));
      end else begin
        matched[hit] = 1;
        // Arrival time: event i of each unit arrived in cycle sent_cycle + i % 4.
        if (e.time_stamp != 32'(longint'(sent_cycle) + (hit % 4) + time_offset))
          fail($sformatf(
               "burst: entry %0d time %0d, arrived at %0d",
               hit,
               e.time_stamp,
               longint'(sent_cycle) + (hit % 4) + time_offset
               ));
      end
    end
    rd_check(RegLogInfo, 32'h0, "burst: log empty after eight pops");

    // ------------------------------------------------------------ arrival timestamps
    // Every input in one cycle: each entry has the time of that cycle, though the queue gives
    // them to the log over several cycles.
    @(negedge clk);
    sent_cycle = cycle;
    for (int i = 0; i < Ext; i++) begin
      ev[i] = make_event(i, 2, 32'hA000_0000 + 32'(i * 4));
      events[i] = ev[i];
    end
    @(negedge clk);
    events = '0;
    repeat (20) @(negedge clk);
    for (int k = 0; k < Entries; k++) begin
      pop_entry(e);
      if (e.time_stamp != 32'(longint'(sent_cycle) + time_offset))
        fail($sformatf(
             "entry %h: time %0d, arrived at %0d",
             e.addr,
             e.time_stamp,
             longint'(sent_cycle) + time_offset
             ));
    end
    wr(RegLogCtrl, 32'h2);
    wr(RegCntOvf, 32'h0);
    wr(RegDropCnt, 32'h0);

    // ------------------------------------------------------------ room kept, corrected evicted
    // Corrected events fill at most Entries - Entries / 2 entries; the next is dropped.
    for (int k = 0; k < Entries; k++) begin
      @(negedge clk);
      events[k%Ext] = make_event(k % Ext, 1, 32'hB000_0000 + 32'(k * 4));
      @(negedge clk);
      events = '0;
      repeat (3) @(negedge clk);
    end
    rd(RegStatus, v);
    if (v[15:8] != 8'(Entries - Entries / 2))
      fail($sformatf("%0d corrected entries kept, room for %0d", v[15:8], Entries - Entries / 2));
    rd_check(RegDropCnt, 32'(Entries / 2), "corrected events dropped at their limit");
    // Uncorrected events take the rest, then evict the oldest corrected entries.
    for (int k = 0; k < Entries; k++) begin
      @(negedge clk);
      ev[k] = make_event(k % Ext, 2, 32'hC000_0000 + 32'(k * 4));
      events[k % Ext] = ev[k];
      @(negedge clk);
      events = '0;
      repeat (3) @(negedge clk);
    end
    rd(RegStatus, v);
    if (v[15:8] != 8'(Entries)) fail("log not full after the uncorrected events");
    // Every corrected entry was evicted: the log holds the uncorrected ones in order.
    for (int k = 0; k < Entries; k++) begin
      pop_entry(e);
      if (e.info != info_of(ev[k]) || e.addr != ev[k].addr)
        fail($sformatf(
             "after eviction, entry %0d is %h %h, expected %h %h",
             k,
             e.info,
             e.addr,
             info_of(
               ev[k]
             ),
             ev[k].addr
             ));
    end
    rd_check(RegDropCnt, 32'(Entries), "corrected events dropped and evicted");
    rd_check(RegCntOvf, 32'(Entries), "LOG_OVF after drops and evictions");
    // A log full of uncorrected entries drops the next one and counts it.
    for (int k = 0; k < Entries + 1; k++) begin
      @(negedge clk);
      events[k%Ext] = make_event(k % Ext, (k == Entries) ? 3 : 2, 32'hD000_0000 + 32'(k * 4));
      @(negedge clk);
      events = '0;
      repeat (3) @(negedge clk);
    end
    rd_check(RegDropCnt, 32'(Entries) | (32'h1 << 24), "fatal event at a full log: DROP_CNT");
    wr(RegLogCtrl, 32'h2);

    // ------------------------------------------------------------ a corrected event gives way
    // Input 13 holds a corrected event that has not left when its uncorrected event comes:
    // the uncorrected one is kept, the corrected one dropped.
    wr(RegDropCnt, 32'h0);
    @(negedge clk);
    for (int i = 0; i < Ext; i++) events[i] = make_event(i, 1, 32'hE000_0000 + 32'(i * 4));
    @(negedge clk);
    events = '0;
    events[13] = make_event(13, 2, 32'hE100_0000);
    @(negedge clk);
    events = '0;
    repeat (24) @(negedge clk);
    rd(RegDropCnt, v);
    if (v[31:16] != 0) fail($sformatf("the uncorrected event did not replace: DROP_CNT %h", v));
    begin
      bit found;
      found = 0;
      for (int k = 0; k < Entries; k++) begin
        pop_entry(e);
        if (e.addr == 32'hE100_0000) found = 1;
      end
      if (!found) fail("the uncorrected event of input 13 is not in the log");
    end
    wr(RegLogCtrl, 32'h2);

    // ------------------------------------------------------------ flood: every event accounted
    wr(RegDropCnt, 32'h0);
    wr(RegCntOvf, 32'h0);
    wr(RegCntCorr, 32'h0);
    wr(RegCntUnc, 32'h0);
    wr(RegCntFatal, 32'h0);
    sent = '{0, 0, 0};
    @(negedge clk);
    for (int c = 0; c < 60; c++) begin
      for (int i = 0; i < Ext; i++) begin
        if ($urandom_range(99) < 45) begin
          int unsigned cls;
          cls = 1 + $urandom_range(2);
          events[i] = make_event(i, cls, 32'hF000_0000 + 32'(c * 64 + i));
          sent[cls-1]++;
        end else begin
          events[i] = '0;
        end
      end
      @(negedge clk);
    end
    events = '0;
    repeat (30) @(negedge clk);
    begin
      logic [31:0] drops;
      // CNT_* count arrivals, DROP_CNT what the log does not hold.
      drain(n);
      rd_check(RegCntCorr, sent[0], "flood: CNT_CORR");
      rd_check(RegCntUnc, sent[1], "flood: CNT_UNC");
      rd_check(RegCntFatal, sent[2], "flood: CNT_FATAL");
      rd(RegDropCnt, drops);
      if (drops[15:0] + drops[23:16] + drops[31:24] + n != sent[0] + sent[1] + sent[2])
        fail($sformatf(
             "flood: %0d logged and DROP_CNT %h for %0d sent", n, drops, sent[0] + sent[1] + sent[2]
             ));
      if (n != Entries) fail($sformatf("flood: %0d entries, the log holds %0d", n, Entries));
      $display("flood: sent %0d/%0d/%0d, DROP_CNT %h", sent[0], sent[1], sent[2], drops);
    end

    // ------------------------------------------------------------ first-event record
    reset_por();
    wr(RegNmiEn, 32'h0);
    rd_check(RegFirstInfo, 32'h0, "FIRST_INFO after the power-on reset");
    ev[0] = make_event(2, 1, 32'h1111_0000);  // corrected: not recorded
    ev[1] = make_event(7, 2, 32'h2222_0000);
    ev[2] = make_event(10, 3, 32'h3333_0000);
    @(negedge clk);
    events[2] = ev[0];
    @(negedge clk);
    events = '0;
    repeat (4) @(negedge clk);
    rd_check(RegFirstInfo, 32'h0, "FIRST_INFO after a corrected event");
    measure_time();
    @(negedge clk);
    sent_cycle = cycle;
    events[7] = ev[1];
    @(negedge clk);
    events[7] = '0;
    events[10] = ev[2];
    @(negedge clk);
    events = '0;
    repeat (4) @(negedge clk);
    rd_check(RegFirstInfo, info_of(ev[1]), "FIRST_INFO");
    rd_check(RegFirstAddr, ev[1].addr, "FIRST_ADDR");
    rd_check(RegFirstTime, 32'(longint'(sent_cycle) + time_offset), "FIRST_TIME");
    wr(RegLogCtrl, 32'h2);
    wr(RegFirstInfo, 32'h0, 1);  // read only
    reset_core();
    rd_check(RegFirstInfo, info_of(ev[1]), "FIRST_INFO after a core reset");
    rd_check(RegFirstAddr, ev[1].addr, "FIRST_ADDR after a core reset");
    rd(RegStatus, v);
    if (!v[7]) fail("STATUS.FIRST_VALID clear");

    if (errors == 0) begin
      $display("PASS tb_fault_queue");
    end else begin
      $display("FAIL tb_fault_queue (%0d errors)", errors);
    end
    $finish;
  end

  initial begin
    #4000000;
    $display("FAIL tb_fault_queue (time-out)");
    $finish;
  end

endmodule
