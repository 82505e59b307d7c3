// tb_fault_log: self-checking test of ib_fault: registers, event queue, log, counters, NMI,
// fatal and safe-state outputs, lock, injection registers and the retire watchdog.
//
// Drives the collector's system-register port and its 14 event inputs; every expectation is
// taken from doc/fault.rst ("Event queue and log", "NMI and escalation", "Retire watchdog") and
// doc/registers.rst: reset values, access errors, events from all sources in one cycle (the
// log keeps the uncorrected ones; counters, overflow and drops add up to what was sent), the
// NMI level one cycle after an enabled event until NMI_ACK, the sticky outputs (kept by a core
// reset, cleared by the power-on reset), a lock that freezes the lockable registers, the
// injection outputs and the retire watchdog's single fatal event. Prints PASS tb_fault_log or
// FAIL tb_fault_log as its last line.
module tb_fault_log;
  import "DPI-C" function void exit(int code);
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

  logic                  req_valid;
  ib_sysreg_req_t        req;
  ib_sysreg_rsp_t        rsp;
  ib_err_event_t [Ext-1:0] events;
  ib_retire_t [1:0]      retire;
  logic                  fetch_enable;
  logic                  sleep;
  logic [15:0]           tmo_i;
  logic [15:0]           tmo_d;
  logic [15:0]           tmo_pp;
  axi_inj_e              inj_i;
  axi_inj_e              inj_d;
  pp_inj_e               inj_pp;
  logic                  inj_i_taken;
  logic                  inj_d_taken;
  logic                  inj_pp_taken;
  ib_err_inject_t        inj_mem[6];
  logic [5:0]            inj_done;
  logic [15:0]           scrub;
  logic                  nmi;
  logic                  fault;
  logic                  fatal;
  logic                  safe;
  logic                  rst_req;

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
    .fetch_enable_i           (fetch_enable),
    .core_sleep_i             (sleep),
    .dbg_halted_i             (1'b0),
    .axi_tmo_i_o              (tmo_i),
    .axi_tmo_d_o              (tmo_d),
    .pp_tmo_o                 (tmo_pp),
    .inj_axi_i_o              (inj_i),
    .inj_axi_i_taken_i        (inj_i_taken),
    .inj_axi_d_o              (inj_d),
    .inj_axi_d_taken_i        (inj_d_taken),
    .inj_pp_o                 (inj_pp),
    .inj_pp_taken_i           (inj_pp_taken),
    .itcm_inject_o            (inj_mem[0]),
    .itcm_inject_done_i       (inj_done[0]),
    .dtcm_inject_o            (inj_mem[1]),
    .dtcm_inject_done_i       (inj_done[1]),
    .icache_inject_data_o     (inj_mem[2]),
    .icache_inject_data_done_i(inj_done[2]),
    .icache_inject_tag_o      (inj_mem[3]),
    .icache_inject_tag_done_i (inj_done[3]),
    .dcache_inject_data_o     (inj_mem[4]),
    .dcache_inject_data_done_i(inj_done[4]),
    .dcache_inject_tag_o      (inj_mem[5]),
    .dcache_inject_tag_done_i (inj_done[5]),
    .scrub_interval_o         (scrub),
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

  // ---------------------------------------------------------------------------------------------
  // System-register accesses: request for one cycle, response in the next
  // ---------------------------------------------------------------------------------------------
  task automatic access (input bit we, input logic [11:0] off, input logic [31:0] wdata,
                         input logic [3:0] be, input bit user, output logic [31:0] rdata,
                         output bit err);
    @(negedge clk);
    req_valid = 1'b1;
    req.we = we;
    req.addr = {4'h2, off};
    req.be = be;
    req.wdata = wdata;
    req.user = user;
    @(negedge clk);
    req_valid = 1'b0;
    req = '0;
    rdata = rsp.rdata;
    err = rsp.err;
  endtask

  task automatic wr(logic [11:0] off, logic [31:0] wdata, bit want_err = 0);
    logic [31:0] rdata;
    bit err;
    access (1, off, wdata, 4'hF, 0, rdata, err);
    if (err != want_err) fail($sformatf("write %h: err %0d, expected %0d", off, err, want_err));
  endtask

  task automatic rd(logic [11:0] off, output logic [31:0] rdata);
    bit err;
    access (0, off, 0, 4'hF, 0, rdata, err);
    if (err) fail($sformatf("read %h: err", off));
  endtask

  task automatic rd_check(logic [11:0] off, logic [31:0] want, string what);
    logic [31:0] v;
    rd(off, v);
    if (v !== want) fail($sformatf("%s (%h) reads %h, expected %h", what, off, v, want));
  endtask

  // ---------------------------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------------------------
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

  // Pulse a set of events for one cycle.
  task automatic send(ib_err_event_t ev[Ext], logic [Ext-1:0] mask);
    @(negedge clk);
    for (int i = 0; i < Ext; i++) events[i] = mask[i] ? ev[i] : '0;
    @(negedge clk);
    events = '0;
  endtask

  // Count NMI pulses and check the sticky outputs
  int unsigned nmi_pulses;
  always @(posedge clk) begin
    if (rst_n && nmi) nmi_pulses++;
  end

  // ---------------------------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------------------------
  typedef struct {
    logic [31:0] info;
    logic [31:0] addr;
  } seen_t;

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

  initial begin
    ib_err_event_t ev[Ext];
    logic [31:0] v;
    logic [31:0] t0;
    logic [31:0] t1;
    bit err;
    int unsigned n_corr;
    int unsigned n_unc;
    int unsigned n_fatal;
    int unsigned sent;
    bit matched[Ext];

    errors = 0;
    cycle = 0;
    nmi_pulses = 0;
    por_n = 1'b0;
    rst_n = 1'b0;
    wdt_rst_n = 1'b0;
    req_valid = 1'b0;
    req = '0;
    events = '0;
    retire = '0;
    fetch_enable = 1'b1;
    sleep = 1'b0;
    inj_i_taken = 1'b0;
    inj_d_taken = 1'b0;
    inj_pp_taken = 1'b0;
    inj_done = '0;
    repeat (4) @(posedge wdt_clk);
    @(negedge clk);
    por_n = 1'b1;
    rst_n = 1'b1;
    wdt_rst_n = 1'b1;
    repeat (5) @(negedge clk);

    // ------------------------------------------------------------ reset values
    rd_check(RegStatus, 32'h0, "STATUS");
    rd_check(RegCtrl, 32'h0, "CTRL");
    rd_check(RegNmiEn, 32'hE, "NMI_EN");
    rd_check(RegEscCtrl, 32'h2, "ESC_CTRL");
    rd_check(RegEscTimeout, 32'h1_0000, "ESC_TIMEOUT");
    rd_check(RegClassThresh, 32'h0, "CLASS_THRESH");
    rd_check(RegDropCnt, 32'h0, "DROP_CNT");
    rd_check(RegRstReq, 32'h0, "RST_REQ");
    rd_check(RegWdtBark, 32'h0, "WDT_BARK");
    rd_check(RegWdtLock, 32'h0, "WDT_LOCK");
    rd_check(RegFirstInfo, 32'h0, "FIRST_INFO");
    rd_check(RegFirstAddr, 32'h0, "FIRST_ADDR");
    rd_check(RegFirstTime, 32'h0, "FIRST_TIME");
    rd_check(RegNmiAck, 32'h0, "NMI_ACK");
    rd_check(RegSafeEn, 32'h4, "SAFE_EN");
    rd_check(RegCntCorr, 32'h0, "CNT_CORR");
    rd_check(RegCntOvf, 32'h0, "CNT_OVF");
    rd_check(RegLogInfo, 32'h0, "LOG_INFO");
    rd_check(RegLogAddr, 32'h0, "LOG_ADDR");
    rd_check(RegLogTime, 32'h0, "LOG_TIME");
    rd_check(RegLogCtrl, 32'h0, "LOG_CTRL");
    rd_check(RegAxiTmoI, 32'h400, "AXI_TMO_I");
    rd_check(RegAxiTmoD, 32'h400, "AXI_TMO_D");
    rd_check(RegPpTmo, 32'h100, "PP_TMO");
    rd_check(RegRwdtLimit, 32'h0, "RWDT_LIMIT");
    rd_check(RegWdtCtrl, 32'h0, "WDT_CTRL");
    rd_check(RegWdtTimeout, 32'd50000, "WDT_TIMEOUT");
    rd_check(RegWdtWindow, 32'h0, "WDT_WINDOW");
    rd_check(RegWdtRefresh, 32'h0, "WDT_REFRESH");
    rd_check(RegInjAxi, 32'h0, "INJ_AXI");
    rd_check(RegInjPp, 32'h0, "INJ_PP");
    rd_check(RegInjMemCtrl, 32'h0, "INJ_MEM_CTRL");
    rd_check(RegScrubIntvl, 32'd1024, "SCRUB_INTVL");
    if (scrub != 16'd1024 || tmo_i != 16'h400 || tmo_d != 16'h400 || tmo_pp != 16'h100)
      fail("configuration outputs differ from the reset values");
    rd(RegTime, t0);
    rd(RegTime, t1);
    if (t1 - t0 != 2) fail($sformatf("TIME advanced by %0d over two accesses", t1 - t0));

    // ------------------------------------------------------------ access errors
    access (0, 12'h0F0, 0, 4'hF, 0, v, err);
    if (!err) fail("read of an unmapped offset answers no err");
    access (0, RegStatus, 0, 4'hF, 1, v, err);
    if (!err) fail("U-mode read answers no err");
    access (1, RegNmiEn, 32'h1, 4'h1, 0, v, err);
    if (!err) fail("partial write answers no err");
    wr(RegStatus, 32'h1, 1);
    wr(RegLogInfo, 32'h1, 1);
    rd_check(RegNmiEn, 32'hE, "NMI_EN after refused writes");

    // ------------------------------------------------------------ configuration outputs
    wr(RegAxiTmoI, 32'h0001_0123);
    wr(RegAxiTmoD, 32'h0000_0456);
    wr(RegPpTmo, 32'h0000_0789);
    wr(RegScrubIntvl, 32'h0000_0200);
    if (tmo_i != 16'h0123 || tmo_d != 16'h0456 || tmo_pp != 16'h0789 || scrub != 16'h200)
      fail("configuration outputs do not follow the registers");
    rd_check(RegAxiTmoI, 32'h0123, "AXI_TMO_I keeps 16 bits");

    // ------------------------------------------------------------ one event, NMI and fault_o
    for (int i = 0; i < Ext; i++) ev[i] = make_event(i, 2, 32'h1000_0000 + 32'(i * 4));
    // The NMI for an uncorrected event is on at reset and is a level held until NMI_ACK.
    @(negedge clk);
    events[3] = ev[3];
    @(posedge clk);
    @(negedge clk);
    events = '0;
    if (!nmi) fail("no NMI one cycle after an uncorrected event at reset");
    repeat (20) @(negedge clk);
    if (!nmi) fail("NMI fell without NMI_ACK");
    rd_check(RegNmiAck, 32'h1, "NMI_ACK reads the NMI");
    wr(RegNmiAck, 32'h0);
    if (!nmi) fail("NMI_ACK written with bit 0 clear lowered the NMI");
    wr(RegNmiAck, 32'h1);
    @(negedge clk);  // the NMI falls in the cycle after the response
    if (nmi) fail("NMI still high after NMI_ACK");
    repeat (3) @(negedge clk);
    if (!fault) fail("fault_o low with an entry in the log");
    if (fatal || safe) fail("fatal or safe state after an uncorrected event");
    rd_check(RegLogInfo, info_of(ev[3]), "LOG_INFO of one event");
    rd_check(RegLogAddr, ev[3].addr, "LOG_ADDR of one event");
    rd_check(RegCntUnc, 32'h1, "CNT_UNC after one event");
    rd_check(RegFirstInfo, info_of(ev[3]), "FIRST_INFO of the first uncorrected event");
    rd_check(RegFirstAddr, ev[3].addr, "FIRST_ADDR of the first uncorrected event");
    wr(RegCntUnc, 32'h0);
    wr(RegLogCtrl, 32'h1);
    rd_check(RegLogInfo, 32'h0, "LOG_INFO after pop");
    if (fault) fail("fault_o high with an empty log");
    rd_check(RegFirstInfo, info_of(ev[3]), "FIRST_INFO after the pop");
    // A corrected event gives no NMI at reset
    nmi_pulses = 0;
    ev[0] = make_event(0, 1, 32'h1000_0040);
    send(ev, 14'h0001);
    repeat (3) @(negedge clk);
    if (nmi_pulses != 0) fail("NMI for a corrected event with NMI_EN.CORR clear");
    rd_check(RegCntCorr, 32'h1, "CNT_CORR");
    wr(RegCntCorr, 32'h0);
    rd_check(RegCntCorr, 32'h0, "CNT_CORR after clear");
    wr(RegLogCtrl, 32'h2);
    rd_check(RegStatus, 32'h80, "STATUS after clear (FIRST_VALID only)");

    // ------------------------------------------------------------ every source in one cycle
    n_corr = 0;
    n_unc = 0;
    n_fatal = 0;
    for (int i = 0; i < Ext; i++) begin
      int unsigned cls;
      cls = (i % 3 == 0) ? 1 : 2;
      ev[i] = make_event(i, cls, 32'h2000_0000 + 32'(i << 20) + 32'(i * 8));
      if (cls == 1) n_corr++;
      else n_unc++;
      matched[i] = 0;
    end
    send(ev, '1);
    repeat (Ext + 4) @(negedge clk);
    rd_check(RegCntCorr, n_corr, "CNT_CORR after 14 events");
    rd_check(RegCntUnc, n_unc, "CNT_UNC after 14 events");
    rd_check(RegCntOvf, Ext - Entries, "CNT_OVF after 14 events (log overflow)");
    // The log keeps the uncorrected events: the corrected ones are dropped or evicted.
    rd_check(RegDropCnt,
             (32'(n_unc > Entries ? n_unc - Entries : 0) << 16) |
             32'(n_unc >= Entries ? n_corr : n_corr - (Entries - n_unc)),
             "DROP_CNT after 14 events");
    rd(RegStatus, v);
    if (v[15:8] != Entries) fail($sformatf("LOG_COUNT %0d, expected %0d", v[15:8], Entries));
    for (int n = 0; n < Entries; n++) begin
      logic [31:0] info;
      logic [31:0] addr;
      int hit;
      rd(RegLogInfo, info);
      rd(RegLogAddr, addr);
      hit = -1;
      for (int i = 0; i < Ext; i++) begin
        if (!matched[i] && info == info_of(ev[i]) && addr == ev[i].addr) hit = i;
      end
      if (hit < 0) fail($sformatf("log entry %h %h matches no sent event", info, addr));
      else matched[hit] = 1;
      if (n_unc >= Entries && info[29:28] != 2'd2)
        fail($sformatf("log entry %h is not uncorrected although %0d were sent", info, n_unc));
      wr(RegLogCtrl, 32'h1);
    end
    rd_check(RegLogInfo, 32'h0, "LOG_INFO after popping every entry");
    wr(RegCntOvf, 32'h0);
    wr(RegCntCorr, 32'h0);
    wr(RegCntUnc, 32'h0);
    wr(RegDropCnt, 32'h0);

    // ------------------------------------------------------------ flood: nothing is lost untold
    sent = 0;
    @(negedge clk);
    for (int c = 0; c < 40; c++) begin
      for (int i = 0; i < Ext; i++) begin
        if ($urandom_range(99) < 60) begin
          events[i] = make_event(i, 1 + $urandom_range(1), 32'h3000_0000 + 32'(c * 64 + i));
          sent++;
        end else begin
          events[i] = '0;
        end
      end
      @(negedge clk);
    end
    events = '0;
    repeat (Ext + 4) @(negedge clk);
    begin
      logic [31:0] c1;
      logic [31:0] c2;
      logic [31:0] ovf;
      logic [31:0] drops;
      rd(RegCntCorr, c1);
      rd(RegCntUnc, c2);
      rd(RegCntOvf, ovf);
      rd(RegDropCnt, drops);
      if (c1 + c2 != sent) fail($sformatf("flood: %0d + %0d counted, %0d sent", c1, c2, sent));
      if (ovf[15:0] + ovf[31:16] != sent - Entries)
        fail($sformatf(
             "flood: LOG_OVF %0d + QUEUE_DROP %0d, expected %0d lost",
             ovf[15:0],
             ovf[31:16],
             sent - Entries
             ));
      if (drops[15:0] + drops[23:16] + drops[31:24] != sent - Entries)
        fail($sformatf("flood: DROP_CNT %h does not add up to %0d", drops, sent - Entries));
      if (ovf[31:16] == 0) fail("flood: no queue drop although the queue was flooded");
      $display("flood: %0d sent, %0d logged or overflowed, %0d dropped", sent, c1 + c2, ovf[31:16]);
    end
    // Two consecutive events from one source with the others quiet: none is lost
    wr(RegLogCtrl, 32'h2);
    wr(RegCntOvf, 32'h0);
    @(negedge clk);
    events[5] = make_event(5, 1, 32'h4000_0000);
    @(negedge clk);
    events[5] = make_event(5, 1, 32'h4000_0004);
    @(negedge clk);
    events = '0;
    repeat (4) @(negedge clk);
    rd_check(RegCntOvf, 32'h0, "two consecutive events of one source");
    rd(RegStatus, v);
    if (v[15:8] != 2) fail("two consecutive events of one source are not both logged");
    wr(RegLogCtrl, 32'h2);

    // ------------------------------------------------------------ fatal and safe state
    if (fatal || safe) fail("fatal or safe state before a fatal event");
    ev[10] = make_event(10, 3, 32'h5000_0000);
    nmi_pulses = 0;
    @(negedge clk);
    events[10] = ev[10];
    @(negedge clk);
    events = '0;
    if (!fatal || !safe || !nmi) fail("fatal event: fault_fatal_o, safe_state_o or NMI missing");
    wr(RegLogCtrl, 32'h2);
    repeat (3) @(negedge clk);
    if (!fatal || !safe) fail("fault_fatal_o or safe_state_o fell before reset");

    // ------------------------------------------------------------ a core reset keeps them
    // A corrected event of a core-reset source (9) in the last cycle before the reset is
    // counted; while the reset holds (core_run_i low), the core-reset sources 8, 9, 10 and 13
    // drive random events, as the clear of their flops may, and none is taken, while a
    // corrected event of a TCM source (1, on the power-on reset) is counted.
    begin : b_reset_events
      logic [31:0] corr0;
      logic [31:0] unc0;
      rd(RegCntCorr, corr0);
      rd(RegCntUnc, unc0);
      @(negedge clk);
      events[9] = make_event(9, 1, 32'h6000_0000);
      @(negedge clk);
      rst_n = 1'b0;
      events = '0;
      for (int c = 0; c < 3; c++) begin
        events[8] = make_event(8, 1 + $urandom_range(2), $urandom);
        events[9] = make_event(9, 1 + $urandom_range(2), $urandom);
        events[10] = make_event(10, 1 + $urandom_range(2), $urandom);
        events[13] = make_event(13, 1 + $urandom_range(2), $urandom);
        events[1] = (c == 1) ? make_event(1, 1, 32'h6000_0100) : '0;
        @(negedge clk);
      end
      events = '0;
      rst_n = 1'b1;
      repeat (3) @(negedge clk);
      rd_check(RegCntCorr, corr0 + 32'd2, "CNT_CORR: last event before a core reset, TCM in it");
      rd_check(RegCntUnc, unc0, "CNT_UNC: an event of a core-reset source taken in the reset");
    end
    if (!fatal || !safe) fail("a core reset cleared fault_fatal_o or safe_state_o");
    if (nmi) fail("the NMI survived a core reset");
    rd_check(RegCntFatal, 32'h1, "CNT_FATAL after a core reset");
    // ------------------------------------------------------------ the power-on reset clears them
    @(negedge clk);
    por_n = 1'b0;
    rst_n = 1'b0;
    @(negedge clk);
    por_n = 1'b1;
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
    if (fatal || safe || fault) fail("outputs not cleared by the power-on reset");
    rd_check(RegCntFatal, 32'h0, "CNT_FATAL after the power-on reset");
    rd_check(RegFirstInfo, 32'h0, "FIRST_INFO after the power-on reset");

    // ------------------------------------------------------------ SAFE_EN and NMI_EN
    wr(RegSafeEn, 32'h2);
    wr(RegNmiEn, 32'h0);
    ev[1] = make_event(1, 2, 32'h5000_1000);
    send(ev, 14'h0002);
    repeat (2) @(negedge clk);
    if (!safe) fail("SAFE_EN.UNC: no safe state on an uncorrected event");
    if (nmi) fail("NMI with NMI_EN clear");
    // UNC and FATAL, once masked, are not set again by a write before the core reset.
    wr(RegNmiEn, 32'hF);
    rd_check(RegNmiEn, 32'h9, "NMI_EN: UNC and FATAL set again after a mask");
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    rd_check(RegNmiEn, 32'hE, "NMI_EN after the core reset");
    // Events in consecutive cycles: one level; an acknowledge in the cycle of a new request
    // keeps it high.
    @(negedge clk);
    for (int c = 0; c < 4; c++) begin
      events[2] = make_event(2, 2, 32'h5000_2000 + 32'(c * 4));
      @(negedge clk);
    end
    events = '0;
    repeat (2) @(negedge clk);
    if (!nmi) fail("no NMI level after 4 uncorrected events");
    // The acknowledge takes effect at the edge that ends the request cycle + 1.
    @(negedge clk);
    req_valid = 1'b1;
    req.we = 1'b1;
    req.addr = {4'h2, RegNmiAck};
    req.be = 4'hF;
    req.wdata = 32'h1;
    req.user = 1'b0;
    @(negedge clk);
    req_valid = 1'b0;
    req = '0;
    events[2] = make_event(2, 2, 32'h5000_3000);
    @(negedge clk);
    events = '0;
    @(negedge clk);
    if (!nmi) fail("an NMI request in the cycle of the acknowledge was lost");
    wr(RegNmiAck, 32'h1);
    @(negedge clk);
    if (nmi) fail("NMI still high after the second NMI_ACK");
    wr(RegLogCtrl, 32'h2);

    // ------------------------------------------------------------ injection registers
    wr(RegInjMemAddr, 32'h2000_0124);
    wr(RegInjMemBits, 32'h0000_2605);  // BIT1 = 38, BIT0 = 5
    wr(RegInjMemCtrl, 32'h8000_0111);  // ARM, TWO, ON_WRITE, target 1 (DTCM)
    for (int t = 0; t < 6; t++) begin
      if (inj_mem[t].armed != (t == 1)) fail($sformatf("inject output %0d armed wrong", t));
    end
    if (inj_mem[1].addr != 32'h2000_0124 || inj_mem[1].mask != (39'h1 << 5 | 39'h1 << 38) ||
        !inj_mem[1].on_write)
      fail("inject output fields wrong");
    @(negedge clk);
    inj_done[1] = 1'b1;
    @(negedge clk);
    inj_done[1] = 1'b0;
    @(negedge clk);
    if (inj_mem[1].armed) fail("inject output still armed after done");
    rd_check(RegInjMemCtrl, 32'h0000_0111, "INJ_MEM_CTRL after done");
    wr(RegInjMemBits, 32'h0000_2845);  // BIT1 = 40 (no bit), BIT0 = 5
    wr(RegInjMemCtrl, 32'h8000_0100);  // ARM, TWO, ITCM
    if (inj_mem[0].mask != (39'h1 << 5)) fail("an index above 38 set a bit");
    wr(RegInjMemCtrl, 32'h0);
    if (inj_mem[0].armed) fail("writing ARM = 0 does not disarm");
    wr(RegInjAxi, 32'h0000_0031);
    if (inj_i != AXI_INJ_SLVERR || inj_d != AXI_INJ_DROP) fail("INJ_AXI outputs wrong");
    @(negedge clk);
    inj_d_taken = 1'b1;
    @(negedge clk);
    inj_d_taken = 1'b0;
    rd_check(RegInjAxi, 32'h1, "INJ_AXI after the data master took its field");
    wr(RegInjPp, 32'h2);
    @(negedge clk);
    inj_pp_taken = 1'b1;
    @(negedge clk);
    inj_pp_taken = 1'b0;
    rd_check(RegInjPp, 32'h0, "INJ_PP after it was taken");

    // ------------------------------------------------------------ lock
    wr(RegCtrl, 32'h1);
    rd_check(RegCtrl, 32'h0, "CTRL reads 0");
    rd(RegStatus, v);
    if (!v[3]) fail("STATUS.LOCKED not set");
    wr(RegNmiEn, 32'h1, 1);
    wr(RegSafeEn, 32'h7, 1);
    wr(RegAxiTmoD, 32'h5, 1);
    wr(RegInjAxi, 32'h1, 1);
    wr(RegWdtCtrl, 32'h1, 1);
    wr(RegScrubIntvl, 32'h1, 1);
    rd_check(RegNmiEn, 32'hE, "NMI_EN while locked");
    wr(RegEscCtrl, 32'h1, 1);
    wr(RegClassThresh, 32'h1, 1);
    wr(RegNmiAck, 32'h1);  // the acknowledge, the records and the reset request stay writable
    wr(RegDropCnt, 32'h0);
    rd_check(RegAxiTmoD, 32'h400, "AXI_TMO_D while locked (reset value)");
    wr(RegCntCorr, 32'h0);  // counters and the log stay writable
    wr(RegLogCtrl, 32'h1);
    wr(RegCtrl, 32'h1);  // LOCK again: allowed
    wr(RegCtrl, 32'h2);  // SAFE_FORCE: allowed while locked
    if (!safe) fail("CTRL.SAFE_FORCE does not set safe_state_o");

    // ------------------------------------------------------------ retire watchdog
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    wr(RegRwdtLimit, 32'd20);
    wr(RegNmiEn, 32'h4);
    // Retire every few cycles: no event
    for (int c = 0; c < 200; c++) begin
      retire[0].valid = (c % 10 == 0);
      retire[0].pc = 32'h1000_0000 + 32'(c * 4);
      @(negedge clk);
    end
    retire = '0;
    rd_check(RegCntFatal, 32'h0, "retire watchdog fired with retirements every 10 cycles");
    // Sleep and fetch disable hold it off
    sleep = 1'b1;
    repeat (60) @(negedge clk);
    sleep = 1'b0;
    fetch_enable = 1'b0;
    repeat (60) @(negedge clk);
    fetch_enable = 1'b1;
    rd_check(RegCntFatal, 32'h0, "retire watchdog fired while asleep or disabled");
    // A stall past the limit: one fatal event with the last PC
    retire[0].valid = 1'b1;
    retire[0].pc = 32'h1000_0ABC;
    @(negedge clk);
    retire = '0;
    repeat (100) @(negedge clk);
    rd_check(RegCntFatal, 32'h1, "retire watchdog: one fatal event per stall");
    rd_check(RegLogInfo, 32'h8000_0000 | (32'd3 << 28) | (32'(ERR_SRC_RETIRE_WDT) << 24),
             "retire watchdog entry");
    rd_check(RegLogAddr, 32'h1000_0ABC, "retire watchdog entry address");
    if (!fatal || !safe) fail("retire watchdog: fatal or safe state missing");

    if (rst_req) fail("reset request without an escalation");
    if (errors == 0) begin
      $display("PASS tb_fault_log");
    end else begin
      $display("FAIL tb_fault_log (%0d errors)", errors);
    end
    $finish;
  end

  initial begin
    #2000000;
    $display("FAIL tb_fault_log (time-out)");
    $finish;
  end

endmodule
