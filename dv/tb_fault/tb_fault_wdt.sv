// tb_fault_wdt: self-checking test of the windowed watchdog of ib_fault on two clocks.
//
// The core clock runs at 425 MHz and the watchdog clock at 50 MHz, unrelated. Expectations
// from doc/fault.rst ("Windowed watchdog"): refreshes inside the window keep it quiet; without
// a refresh the bark (uncorrected, NMI by NMI_EN.WDT) comes at WDT_BARK and the bite (fatal,
// safe state whatever SAFE_EN, reset request) at WDT_TIMEOUT; an early refresh and a wrong
// key are reported and do not restart the counter; a valid refresh clears the bark state; the
// locks freeze the configuration; a core reset alone at any of 24 points stops the watchdog
// with nothing reported afterwards, and a watchdog reset alone at any of 12 points leaves it
// running again with its configuration. Event times are checked against the thresholds within
// the crossing latency. Prints PASS tb_fault_wdt or FAIL tb_fault_wdt as its last line.
module tb_fault_wdt;
  import "DPI-C" function void exit(int code);
  import ib_pkg::*;
  import ib_if_pkg::*;
  import ib_fault_pkg::*;

  localparam ib_cfg_t Cfg = IbCfgChannel;
  localparam int unsigned Ext = 14;
  localparam int unsigned Timeout = 60;  // watchdog cycles
  localparam int unsigned Window = 20;
  localparam int unsigned Bark = 40;

  logic clk;
  logic por_n;
  logic rst_n;
  logic wdt_clk;
  logic wdt_rst_n;
  longint unsigned cycle;
  longint unsigned wdt_cycle;
  int unsigned errors;

  initial begin
    clk = 1'b0;
    forever #1.176 clk = !clk;
  end

  initial begin
    wdt_clk = 1'b0;
    #3.3;
    forever #10 wdt_clk = !wdt_clk;
  end

  always @(posedge clk) cycle <= cycle + 1;
  always @(posedge wdt_clk) wdt_cycle <= wdt_cycle + 1;

  logic           req_valid;
  ib_sysreg_req_t req;
  ib_sysreg_rsp_t rsp;
  logic           nmi;
  logic           fault;
  logic           fatal;
  logic           safe;
  logic           rst_req;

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
    .event_i                  ('0),
    .retire_i                 ('0),
    .fetch_enable_i           (1'b1),
    .core_sleep_i             (1'b0),
    .dbg_halted_i             (1'b0),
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
    if (errors <= 30) $display("ERROR wdt cycle %0d: %s", wdt_cycle, msg);
  endtask

  task automatic access (input bit we, input logic [11:0] off, input logic [31:0] wdata,
                         output logic [31:0] rdata, output bit err);
    @(negedge clk);
    req_valid = 1'b1;
    req.we = we;
    req.addr = {4'h2, off};
    req.be = 4'hF;
    req.wdata = wdata;
    req.user = 1'b0;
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

  task automatic refresh();
    wr(RegWdtRefresh, WdtKey1);
    wr(RegWdtRefresh, WdtKey2);
  endtask

  task automatic wait_wdt(int unsigned n);
    repeat (n) @(posedge wdt_clk);
  endtask

  // NMI rising edges
  int unsigned nmi_pulses;
  logic        nmi_q;
  always @(posedge clk) begin
    nmi_q <= nmi;
    if (rst_n && nmi && !nmi_q) nmi_pulses++;
  end

  // Pop the oldest entry and check it is a watchdog fault of the given class and syndrome.
  task automatic expect_entry(int unsigned cls, logic [3:0] syn, string what);
    logic [31:0] v;
    rd(RegLogInfo, v);
    if (!v[31] || v[29:28] != 2'(cls) || v[27:24] != 4'(ERR_SRC_WINDOW_WDT) ||
        v[19:16] != syn) begin
      fail($sformatf("%s: entry %h, expected class %0d syndrome %h", what, v, cls, syn));
    end
    wr(RegLogCtrl, 32'h1);
    repeat (2) @(negedge clk);  // fault_o follows the pop
  endtask

  task automatic expect_empty(string what);
    logic [31:0] v;
    rd(RegLogInfo, v);
    if (v[31]) fail($sformatf("%s: unexpected entry %h", what, v));
  endtask

  task automatic reset_all();
    @(negedge clk);
    por_n = 1'b0;
    rst_n = 1'b0;
    wdt_rst_n = 1'b0;
    wait_wdt(3);
    @(negedge clk);
    por_n = 1'b1;
    rst_n = 1'b1;
    wdt_rst_n = 1'b1;
    wait_wdt(3);
    nmi_pulses = 0;
  endtask

  // Core reset alone, for a few core cycles.
  task automatic reset_core();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
  endtask

  // Watchdog reset alone, for a few watchdog cycles.
  task automatic reset_wdt();
    @(negedge wdt_clk);
    wdt_rst_n = 1'b0;
    wait_wdt(2);
    @(negedge wdt_clk);
    wdt_rst_n = 1'b1;
  endtask

  // Waits until the log holds an entry or n watchdog cycles passed.
  task automatic wait_entry(int unsigned n);
    longint unsigned t;
    t = wdt_cycle;
    while (!fault && wdt_cycle < t + n) @(posedge clk);
  endtask

  // Start the watchdog and wait until the watchdog domain runs; returns its wdt cycle.
  task automatic start(output longint unsigned t_start);
    logic [31:0] v;
    wr(RegWdtTimeout, Timeout);
    wr(RegWdtWindow, Window);
    wr(RegWdtCtrl, 32'h1);
    do rd(RegWdtStatus, v); while (!v[0]);
    t_start = wdt_cycle;
  endtask

  initial begin
    longint unsigned t0;
    longint unsigned t1;
    logic [31:0] v;

    errors = 0;
    cycle = 0;
    wdt_cycle = 0;
    nmi_pulses = 0;
    req_valid = 1'b0;
    req = '0;
    por_n = 1'b0;
    rst_n = 1'b0;
    wdt_rst_n = 1'b0;
    reset_all();

    // ------------------------------------------------------------ refreshes in the window
    start(t0);
    for (int n = 0; n < 10; n++) begin
      wait_wdt((Window + Timeout) / 2);
      refresh();
      t0 = wdt_cycle;
    end
    wait_wdt(4);
    expect_empty("refreshes inside the window");
    rd(RegWdtStatus, v);
    if (v[1] || v[3]) fail("bark or bite state after good refreshes");
    if (nmi_pulses != 0 || safe) fail("NMI or safe state after good refreshes");

    // ------------------------------------------------------------ no refresh, no bark: bite
    wait_entry(3 * Timeout);
    t1 = wdt_cycle;
    if (!fault) fail("no bite without a refresh");
    else if (t1 < t0 + Timeout || t1 > t0 + Timeout + 8)
      fail($sformatf("bite %0d watchdog cycles after the refresh, timeout %0d", t1 - t0, Timeout));
    wait_wdt(2);
    if (!safe || !fatal) fail("bite: no safe state or fatal");
    if (!rst_req) fail("bite: no reset request");
    rd(RegRstReq, v);
    if (v != 32'h1001) fail($sformatf("bite: RST_REQ %h, expected 1001", v));
    rd(RegWdtStatus, v);
    if (!v[3]) fail("WDT_STATUS.BITTEN not set after the bite");
    expect_entry(3, 4'b1001, "bite");
    wait_wdt(3 * Timeout);
    expect_empty("after the bite the watchdog stands still");
    // The reset request falls at the core reset; the cause stays until the power-on reset.
    reset_core();
    if (rst_req) fail("reset request still high after the core reset");
    rd(RegRstReq, v);
    if (v != 32'h1000) fail($sformatf("RST_REQ after the core reset %h, expected 1000", v));
    wr(RegRstReq, 32'h1000);
    rd(RegRstReq, v);
    if (v != 0) fail("RST_REQ.CAUSE not cleared by a write of 1");

    // ------------------------------------------------------------ bark, then bite
    reset_all();
    wr(RegWdtBark, Bark);
    start(t0);
    wait_entry(3 * Timeout);
    t1 = wdt_cycle;
    if (!fault) fail("no bark");
    else if (t1 < t0 + Bark || t1 > t0 + Bark + 8)
      fail($sformatf("bark %0d watchdog cycles after the start, threshold %0d", t1 - t0, Bark));
    wait_wdt(2);
    if (nmi_pulses != 1) fail($sformatf("%0d NMIs on the bark", nmi_pulses));
    if (safe || fatal || rst_req) fail("safe state, fatal or reset request on the bark");
    rd(RegWdtStatus, v);
    if (!v[1]) fail("WDT_STATUS.BARKED not set after the bark");
    expect_entry(2, 4'b0001, "bark");
    wait_entry(3 * Timeout);
    t1 = wdt_cycle;
    if (!fault) fail("no bite after the bark");
    else if (t1 < t0 + Timeout || t1 > t0 + Timeout + 8)
      fail($sformatf("bite %0d watchdog cycles after the start, timeout %0d", t1 - t0, Timeout));
    wait_wdt(2);
    expect_entry(3, 4'b1001, "bite after the bark");
    if (!safe || !rst_req) fail("no safe state or reset request on the bite");

    // ------------------------------------------------------------ early refresh, wrong keys
    reset_all();
    wr(RegSafeEn, 32'h0);  // the bite asserts the safe state whatever SAFE_EN
    wr(RegWdtBark, Bark);
    start(t0);
    wait_wdt(Window / 4);
    refresh();  // before the window opens: reported, the counter keeps running
    wait_wdt(6);
    expect_entry(2, 4'b0010, "early refresh");
    wait_entry(3 * Timeout);
    t1 = wdt_cycle;
    if (t1 > t0 + Bark + 8) fail("the early refresh restarted the counter (bark late)");
    expect_entry(2, 4'b0001, "bark after an early refresh");
    refresh();  // valid: restarts the counter and clears the bark state
    t0 = wdt_cycle;
    wait_wdt(6);
    rd(RegWdtStatus, v);
    if (v[1]) fail("a valid refresh did not clear the bark state");
    expect_empty("valid refresh");
    wait_wdt(Window + 2);
    wr(RegWdtRefresh, 32'h1234_5678);  // wrong key
    wait_wdt(6);
    expect_entry(2, 4'b0100, "wrong key");
    wr(RegWdtRefresh, WdtKey1);
    wr(RegWdtRefresh, WdtKey1);  // first key twice: wrong key
    wait_wdt(6);
    expect_entry(2, 4'b0100, "first key twice");
    wait_entry(3 * Timeout);
    expect_entry(2, 4'b0001, "bark after the wrong keys");
    wait_entry(3 * Timeout);
    t1 = wdt_cycle;
    if (t1 > t0 + Timeout + 8) fail("a wrong key restarted the counter (bite late)");
    expect_entry(3, 4'b1001, "bite with SAFE_EN = 0");
    if (!safe) fail("bite with SAFE_EN = 0 does not assert the safe state");

    // ------------------------------------------------------------ NMI_EN.WDT alone
    reset_all();
    wr(RegNmiEn, 32'h8);
    wr(RegWdtBark, Bark);
    start(t0);
    wait_wdt(Bark + 10);
    if (nmi_pulses != 1) fail($sformatf("NMI_EN.WDT: %0d NMIs", nmi_pulses));
    wr(RegNmiAck, 32'h1);
    wr(RegNmiEn, 32'h0);
    nmi_pulses = 0;
    wait_wdt(Timeout + 10);
    if (nmi_pulses != 0 || nmi) fail("NMI on the bite with NMI_EN clear");

    // ------------------------------------------------------------ disable, locks
    reset_all();
    start(t0);
    wr(RegWdtCtrl, 32'h0);
    do rd(RegWdtStatus, v); while (v[0]);
    wait_wdt(2 * Timeout);
    expect_empty("disabled watchdog");
    wr(RegWdtLock, 32'h1);
    rd(RegWdtLock, v);
    if (v != 1) fail("WDT_LOCK does not read 1");
    rd(RegWdtStatus, v);
    if (!v[4]) fail("WDT_STATUS.LOCKED not set");
    wr(RegWdtCtrl, 32'h1, 1);
    wr(RegWdtTimeout, 32'h10, 1);
    wr(RegWdtWindow, 32'h10, 1);
    wr(RegWdtBark, 32'h10, 1);
    wr(RegNmiEn, 32'h8);  // the other registers stay writable
    rd(RegWdtCtrl, v);
    if (v != 0) fail("WDT_CTRL changed while WDT_LOCK is set");
    refresh();  // refresh stays writable; ignored while disabled
    wait_wdt(6);
    expect_empty("refresh of a disabled watchdog");
    reset_core();  // the lock ends with the core reset
    wr(RegWdtTimeout, Timeout);
    wr(RegCtrl, 32'h1);
    wr(RegWdtCtrl, 32'h1, 1);

    // ------------------------------------------------------------ core reset alone, 24 points
    for (int p = 0; p < 24; p++) begin
      reset_all();
      wr(RegWdtBark, Bark);
      start(t0);
      // From before the bark to after the bite, with the crossings busy at some points
      wait_wdt(p * (Timeout + 12) / 24);
      if (p % 3 == 1) wr(RegWdtRefresh, 32'hDEAD_0000);
      @(negedge clk);
      repeat (p % 5) @(negedge clk);
      rst_n = 1'b0;
      repeat (2 + p % 3) @(negedge clk);
      rst_n = 1'b1;
      wr(RegLogCtrl, 32'h2);
      wr(RegCntUnc, 32'h0);
      wr(RegCntFatal, 32'h0);
      t0 = wdt_cycle;
      wait_wdt(8);
      rd(RegWdtCtrl, v);
      if (v != 0) fail($sformatf("point %0d: WDT_CTRL %h after the core reset", p, v));
      rd(RegWdtStatus, v);
      if (v[0] || v[1] || v[3])
        fail($sformatf("point %0d: WDT_STATUS %h: the watchdog runs after the core reset", p, v));
      wait_wdt(2 * Timeout);
      rd(RegCntFatal, v);
      if (v != 0) fail($sformatf("point %0d: %0d fatal events after the core reset", p, v));
      rd(RegCntUnc, v);
      if (v != 0) fail($sformatf("point %0d: %0d uncorrected events after the reset", p, v));
    end

    // ------------------------------------------------------------ watchdog reset alone
    for (int p = 0; p < 12; p++) begin
      reset_all();
      wr(RegWdtBark, Bark);
      start(t0);
      wait_wdt(p * (Timeout - 10) / 12);
      if (p % 3 == 2) refresh();
      reset_wdt();
      t0 = wdt_cycle;
      wr(RegLogCtrl, 32'h2);
      wr(RegCntUnc, 32'h0);
      // Enabled again with the configuration of the registers, counting from the reset.
      wait_wdt(8);
      rd(RegWdtStatus, v);
      if (!v[0] || v[1] || v[3])
        fail($sformatf("point %0d: WDT_STATUS %h after a watchdog reset", p, v));
      wr(RegLogCtrl, 32'h2);
      wait_entry(3 * Timeout);
      t1 = wdt_cycle;
      if (!fault || t1 < t0 + Bark || t1 > t0 + Bark + 14)
        fail($sformatf("point %0d: bark %0d cycles after the watchdog reset", p, t1 - t0));
      else expect_entry(2, 4'b0001, "bark after a watchdog reset");
    end

    if (errors == 0) begin
      $display("PASS tb_fault_wdt");
    end else begin
      $display("FAIL tb_fault_wdt (%0d errors)", errors);
    end
    $finish;
  end

  initial begin
    #20000000;
    $display("FAIL tb_fault_wdt (time-out)");
    $finish;
  end

endmodule
