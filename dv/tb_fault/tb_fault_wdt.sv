// tb_fault_wdt: self-checking test of the windowed watchdog of ib_fault on two clocks.
//
// The core clock runs at 425 MHz and the watchdog clock at 50 MHz, unrelated. Expectations
// from doc/fault.rst ("Windowed watchdog"): refreshes inside the window keep it quiet; no
// refresh gives a first fault (uncorrected, NMI by NMI_EN.WDT) and then a second one (fatal,
// safe state whatever SAFE_EN); an early refresh and a wrong key are faults; a valid refresh
// clears the first-fault state; a first key written twice is a wrong key; the lock freezes
// the configuration. Fault times are checked against the timeout within the crossing
// latency. Prints PASS tb_fault_wdt or FAIL tb_fault_wdt as its last line.
module tb_fault_wdt;
  import "DPI-C" function void exit(int code);
  import ib_pkg::*;
  import ib_if_pkg::*;
  import ib_fault_pkg::*;

  localparam ib_cfg_t Cfg = IbCfgChannel;
  localparam int unsigned Ext = 14;
  localparam int unsigned Timeout = 60;  // watchdog cycles
  localparam int unsigned Window = 20;

  logic clk;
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

  ib_fault #(
    .Cfg(Cfg)
  ) u_dut (
    .clk_i                    (clk),
    .rst_ni                   (rst_n),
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
    .safe_state_o             (safe)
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

  // Fault entries of the log, in order
  int unsigned nmi_pulses;
  always @(posedge clk) begin
    if (rst_n && nmi) nmi_pulses++;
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
  endtask

  task automatic expect_empty(string what);
    logic [31:0] v;
    rd(RegLogInfo, v);
    if (v[31]) fail($sformatf("%s: unexpected entry %h", what, v));
  endtask

  task automatic reset_all();
    @(negedge clk);
    rst_n = 1'b0;
    wdt_rst_n = 1'b0;
    wait_wdt(3);
    @(negedge clk);
    rst_n = 1'b1;
    wdt_rst_n = 1'b1;
    wait_wdt(3);
  endtask

  // Start the watchdog and wait until the watchdog domain runs; returns its wdt cycle.
  task automatic start(output longint unsigned t_start);
    logic [31:0] v;
    wr(RegWdtTimeout, Timeout);
    wr(RegWdtWindow, Window);
    wr(RegWdtCtrl, 32'h1);
    t_start = wdt_cycle;
    do rd(RegWdtStatus, v); while (!v[0]);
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
    if (v[1]) fail("first-fault state after good refreshes");
    if (nmi_pulses != 0 || safe) fail("NMI or safe state after good refreshes");

    // ------------------------------------------------------------ no refresh: first, second
    while (!fault && wdt_cycle < t0 + 3 * Timeout) @(posedge clk);
    t1 = wdt_cycle;
    if (!fault) fail("no fault without a refresh");
    else if (t1 < t0 + Timeout || t1 > t0 + Timeout + 8)
      fail($sformatf(
           "first fault %0d watchdog cycles after the refresh, timeout %0d", t1 - t0, Timeout));
    wait_wdt(2);
    if (nmi_pulses != 1) fail($sformatf("%0d NMI pulses on the first fault", nmi_pulses));
    if (safe || fatal) fail("safe state or fatal on the first fault");
    rd(RegWdtStatus, v);
    if (!v[1]) fail("WDT_STATUS.FIRST not set after the first fault");
    expect_entry(2, 4'b0001, "first fault");
    t0 = wdt_cycle;
    while (!safe && wdt_cycle < t0 + 3 * Timeout) @(posedge clk);
    if (!safe || !fatal) fail("no safe state on the second fault");
    wait_wdt(2);
    expect_entry(3, 4'b1001, "second fault");

    // ------------------------------------------------------------ early refresh, then recovery
    reset_all();
    nmi_pulses = 0;
    wr(RegSafeEn, 32'h0);  // the second fault asserts the safe state whatever SAFE_EN
    start(t0);
    wait_wdt(Window / 4);
    refresh();  // before the window opens
    wait_wdt(6);
    expect_entry(2, 4'b0010, "early refresh");
    wait_wdt((Window + Timeout) / 2);
    refresh();  // valid: clears the first-fault state
    wait_wdt(6);
    rd(RegWdtStatus, v);
    if (v[1]) fail("a valid refresh did not clear the first-fault state");
    expect_empty("valid refresh");
    wait_wdt((Window + Timeout) / 2);
    wr(RegWdtRefresh, 32'h1234_5678);  // wrong key: first fault again
    wait_wdt(6);
    expect_entry(2, 4'b0100, "wrong key");
    wait_wdt((Window + Timeout) / 2);
    wr(RegWdtRefresh, WdtKey1);
    wr(RegWdtRefresh, WdtKey1);  // first key twice: wrong key, now the second fault
    wait_wdt(6);
    expect_entry(3, 4'b1100, "first key twice");
    if (!safe) fail("second fault with SAFE_EN = 0 does not assert the safe state");

    // ------------------------------------------------------------ NMI_EN.WDT alone
    reset_all();
    nmi_pulses = 0;
    wr(RegNmiEn, 32'h8);
    start(t0);
    wait_wdt(Timeout + 10);
    if (nmi_pulses != 1) fail($sformatf("NMI_EN.WDT: %0d NMI pulses", nmi_pulses));
    wr(RegNmiEn, 32'h0);
    nmi_pulses = 0;
    wait_wdt(Timeout + 10);
    if (nmi_pulses != 0) fail("NMI on the second fault with NMI_EN clear");

    // ------------------------------------------------------------ disable, lock
    reset_all();
    start(t0);
    wr(RegWdtCtrl, 32'h0);
    do rd(RegWdtStatus, v); while (v[0]);
    wait_wdt(2 * Timeout);
    expect_empty("disabled watchdog");
    wr(RegCtrl, 32'h1);
    wr(RegWdtCtrl, 32'h1, 1);
    wr(RegWdtTimeout, 32'h10, 1);
    rd(RegWdtCtrl, v);
    if (v != 0) fail("WDT_CTRL changed while locked");
    refresh();  // refresh stays writable; ignored while disabled
    wait_wdt(6);
    expect_empty("refresh of a disabled watchdog");

    if (errors == 0) begin
      $display("PASS tb_fault_wdt");
    end else begin
      $display("FAIL tb_fault_wdt (%0d errors)", errors);
    end
    $finish;
  end

  initial begin
    #5000000;
    $display("FAIL tb_fault_wdt (time-out)");
    $finish;
  end

endmodule
