// tb_fault_esc: self-checking test of the NMI, the escalation and the reset domains of ib_fault.
//
// Expectations from doc/fault.rst ("NMI and escalation", "Reset domains", "Retire watchdog")
// and doc/registers.rst: the NMI for uncorrected and fatal events is on at reset, can be
// masked and not set again; the NMI is a level until NMI_ACK; an NMI not acknowledged within
// ESC_TIMEOUT cycles escalates to the safe state and the reset request, not counting cycles
// halted by debug; ESC_CTRL.RST_EN, the class thresholds and the software request; the reset
// request falls at the core reset while the cause, the log, the counters, the first-event
// record and the safe state stay; events at the TCM inputs during a core reset are logged;
// the retire watchdog pauses while halted. Prints PASS tb_fault_esc or FAIL tb_fault_esc as
// its last line.
module tb_fault_esc;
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

  // Sends one event on input src for one cycle.
  task automatic pulse(int unsigned src, int unsigned cls, logic [31:0] addr);
    @(negedge clk);
    events[src] = make_event(src, cls, addr);
    @(negedge clk);
    events = '0;
  endtask

  // Waits until the NMI rises or n cycles passed; returns the cycle it was seen high.
  task automatic wait_nmi(int unsigned n, output longint unsigned t);
    t = 0;
    for (int unsigned c = 0; c < n && t == 0; c++) begin
      @(negedge clk);
      if (nmi) t = cycle;
    end
  endtask

  // Waits until the safe state rises or n cycles passed; returns the cycle it was seen high.
  task automatic wait_safe(int unsigned n, output longint unsigned t);
    t = 0;
    for (int unsigned c = 0; c < n && t == 0; c++) begin
      @(negedge clk);
      if (safe) t = cycle;
    end
  endtask

  localparam int unsigned EscTmo = 60;

  initial begin
    logic [31:0] v;
    longint unsigned t_nmi;
    longint unsigned t_safe;
    int unsigned n;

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

    // ------------------------------------------------------------ NMI at reset, one-way mask
    rd_check(RegNmiEn, 32'hE, "NMI_EN at reset");
    pulse(SrcDcache, 2, 32'h1000_0000);
    wait_nmi(4, t_nmi);
    if (t_nmi == 0) fail("no NMI for an uncorrected event at reset");
    wr(RegNmiAck, 32'h1);
    pulse(SrcDcache, 3, 32'h1000_0004);
    wait_nmi(4, t_nmi);
    if (t_nmi == 0) fail("no NMI for a fatal event at reset");
    wr(RegNmiAck, 32'h1);
    wr(RegNmiEn, 32'h8);  // mask UNC and FATAL
    wr(RegNmiEn, 32'hE);  // cannot set them again
    rd_check(RegNmiEn, 32'h8, "NMI_EN.UNC and FATAL set again after a mask");
    pulse(SrcDcache, 2, 32'h1000_0008);
    wait_nmi(6, t_nmi);
    if (t_nmi != 0) fail("NMI for an uncorrected event after the mask");
    wr(RegNmiEn, 32'h9);  // CORR is a plain enable
    rd_check(RegNmiEn, 32'h9, "NMI_EN.CORR");
    pulse(SrcDcache, 1, 32'h1000_000C);
    wait_nmi(4, t_nmi);
    if (t_nmi == 0) fail("no NMI for a corrected event with NMI_EN.CORR");
    wr(RegNmiAck, 32'h1);
    reset_por();

    // ------------------------------------------------------------ escalation timer
    wr(RegEscTimeout, EscTmo);
    wr(RegEscCtrl, 32'h3);
    // Acknowledged in time: no escalation
    pulse(SrcLsu, 2, 32'h2000_0000);
    wait_nmi(4, t_nmi);
    repeat (EscTmo / 2) @(negedge clk);
    rd(RegStatus, v);
    if (!v[6]) fail("STATUS.ESC_RUN clear while the NMI waits");
    wr(RegNmiAck, 32'h1);
    repeat (2 * EscTmo) @(negedge clk);
    if (safe || rst_req) fail("escalation although the NMI was acknowledged in time");
    rd_check(RegRstReq, 32'h0, "RST_REQ after an NMI acknowledged in time");
    // Not acknowledged: the safe state and the reset request after ESC_TIMEOUT cycles
    pulse(SrcLsu, 2, 32'h2000_0004);
    wait_nmi(4, t_nmi);
    wait_safe(3 * EscTmo, t_safe);
    if (t_safe == 0) fail("no escalation of an unacknowledged NMI");
    else if (t_safe < t_nmi + EscTmo || t_safe > t_nmi + EscTmo + 3)
      fail($sformatf("escalation %0d cycles after the NMI, ESC_TIMEOUT %0d", t_safe - t_nmi, EscTmo
           ));
    if (!rst_req) fail("no reset request on the escalation");
    rd_check(RegRstReq, 32'h0000_0101, "RST_REQ after the escalation timer");
    rd(RegStatus, v);
    if (v[6]) fail("STATUS.ESC_RUN still set after the escalation");
    // The reset request falls at the core reset; the records stay.
    rd(RegCntUnc, v);
    reset_core();
    if (rst_req) fail("reset request after the core reset");
    if (!safe) fail("the core reset cleared the safe state");
    rd_check(RegRstReq, 32'h0000_0100, "RST_REQ.CAUSE after the core reset");
    rd_check(RegCntUnc, v, "CNT_UNC after the core reset");
    rd(RegStatus, v);
    if (v[15:8] != 2) fail($sformatf("%0d log entries after the core reset, 2 expected", v[15:8]));
    rd_check(RegFirstAddr, 32'h2000_0000, "FIRST_ADDR after the core reset");
    rd_check(RegEscCtrl, 32'h2, "ESC_CTRL after the core reset");
    wr(RegRstReq, 32'h0000_0100);
    rd_check(RegRstReq, 32'h0, "RST_REQ after clearing its cause");

    // ------------------------------------------------------------ halted by debug: paused
    reset_por();
    wr(RegEscTimeout, EscTmo);
    wr(RegEscCtrl, 32'h3);
    pulse(SrcLsu, 2, 32'h2100_0000);
    wait_nmi(4, t_nmi);
    repeat (EscTmo / 2) @(negedge clk);
    halted = 1'b1;
    repeat (4 * EscTmo) @(negedge clk);
    if (safe) fail("escalation while the core is halted by debug");
    halted = 1'b0;
    wait_safe(3 * EscTmo, t_safe);
    if (t_safe == 0) fail("no escalation after the halt");
    else if (t_safe < t_nmi + 5 * EscTmo || t_safe > t_nmi + 5 * EscTmo + 3)
      fail($sformatf(
           "escalation %0d cycles after the NMI, %0d of them halted", t_safe - t_nmi, 4 * EscTmo));

    // ------------------------------------------------------------ reset request off
    reset_por();
    wr(RegEscTimeout, 32'd10);
    wr(RegEscCtrl, 32'h1);
    pulse(SrcLsu, 2, 32'h2200_0000);
    wait_safe(40, t_safe);
    if (t_safe == 0) fail("ESC_CTRL.RST_EN = 0: no safe state");
    if (rst_req) fail("ESC_CTRL.RST_EN = 0: reset request");
    rd_check(RegRstReq, 32'h0000_0100, "RST_REQ with RST_EN = 0");

    // ------------------------------------------------------------ class thresholds
    reset_por();
    wr(RegNmiEn, 32'h0);
    wr(RegClassThresh, 32'h0000_0003);  // corrected: 3
    rd_check(RegClassThresh, 32'h3, "CLASS_THRESH");
    pulse(SrcItcm, 1, 32'h3000_0000);
    pulse(SrcItcm, 1, 32'h3000_0004);
    repeat (4) @(negedge clk);
    if (safe) fail("escalation below the threshold");
    pulse(SrcItcm + 1, 1, 32'h3000_0008);
    repeat (4) @(negedge clk);
    if (!safe || !rst_req) fail("no escalation at the corrected threshold");
    rd_check(RegRstReq, 32'h0000_0201, "RST_REQ at the corrected threshold");
    reset_por();
    wr(RegNmiEn, 32'h0);
    wr(RegClassThresh, 32'h0001_0000);  // fatal: 1
    // Three events in one cycle: the uncorrected threshold (0) stays off
    @(negedge clk);
    events[0] = make_event(0, 2, 32'h3100_0000);
    events[4] = make_event(4, 2, 32'h3100_0004);
    events[9] = make_event(9, 3, 32'h3100_0008);
    @(negedge clk);
    events = '0;
    repeat (4) @(negedge clk);
    rd_check(RegRstReq, 32'h0000_0801, "RST_REQ at the fatal threshold");

    // ------------------------------------------------------------ software request
    reset_por();
    wr(RegRstReq, 32'h8000_0000);
    repeat (2) @(negedge clk);
    if (!rst_req || !safe) fail("no reset request on the software request");
    rd_check(RegRstReq, 32'h0000_2001, "RST_REQ after the software request");

    // ------------------------------------------------------------ records across a core reset
    reset_por();
    wr(RegNmiEn, 32'h0);
    for (int k = 0; k < 3; k++) pulse(SrcDtcm + 1, 2, 32'h4000_0000 + 32'(k * 4));
    pulse(SrcDtcm + 1, 1, 32'h4000_0100);
    repeat (6) @(negedge clk);
    // Events at a TCM input during the core reset are logged as well.
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    events[SrcDtcm+3] = make_event(SrcDtcm + 3, 1, 32'h4000_0200);
    @(negedge clk);
    events = '0;
    rst_n = 1'b1;
    repeat (6) @(negedge clk);
    rd_check(RegCntUnc, 32'd3, "CNT_UNC across a core reset");
    rd_check(RegCntCorr, 32'd2, "CNT_CORR across a core reset");
    drain(n);
    if (n != 5) fail($sformatf("%0d log entries across a core reset, 5 expected", n));
    rd_check(RegFirstAddr, 32'h4000_0000, "FIRST_ADDR across a core reset");

    // ------------------------------------------------------------ retire watchdog and halt
    reset_por();
    wr(RegNmiEn, 32'h0);
    wr(RegRwdtLimit, 32'd40);
    @(negedge clk);
    retire[0].valid = 1'b1;
    retire[0].pc = 32'h5000_0100;
    @(negedge clk);
    retire = '0;
    repeat (20) @(negedge clk);
    halted = 1'b1;
    repeat (200) @(negedge clk);
    rd_check(RegCntFatal, 32'h0, "retire watchdog fired while halted by debug");
    halted = 1'b0;
    repeat (30) @(negedge clk);
    rd_check(RegCntFatal, 32'h1, "retire watchdog after the halt (paused, then the rest)");
    rd_check(RegLogAddr, 32'h5000_0100, "retire watchdog entry");

    if (errors == 0) begin
      $display("PASS tb_fault_esc");
    end else begin
      $display("FAIL tb_fault_esc (%0d errors)", errors);
    end
    $finish;
  end

  initial begin
    #4000000;
    $display("FAIL tb_fault_esc (time-out)");
    $finish;
  end

endmodule
