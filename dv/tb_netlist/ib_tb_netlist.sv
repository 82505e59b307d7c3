// ib_tb_netlist: test bench of the synthesized gate-level netlist of ib_top in Icarus Verilog.
//
// Every flop and macro word starts unknown (no reset values in the cells, no initial state).
// 1. Reset from X: the three resets are held low for ResetCycles core cycles and released;
//    ReleaseCycles later every control output (valid, ready, request, fault and safe-state
//    outputs) must be known, and stays checked at every falling clock edge until the end.
// 2. One program: the images +itcm=<hex> and +dtcm=<hex> (one 32-bit word a line, from
//    address 0 of each TCM) are written through the AXI slave port (single-beat writes, which
//    wait for the TCM initializers), fetch_enable_i rises with boot_addr_i at ITCM, and the
//    word at +tohost=<hex address> is read through the AXI slave port every PollCycles until
//    its bit 0 is set: code = tohost >> 1, 0 is a pass (sw/crt0.S). The program checks itself
//    against constants from the ISA specification (dv/tests/cases/isa).
// The last line is "PASS netlist_<name>" or "FAIL netlist_<name> (<reason>)".
// Handshakes: the AXI master holds valid and payload until ready; B and R are always taken.
`timescale 1ps / 1ps
module ib_tb_netlist;
  // Configuration of the netlist (channel): 32-bit AXI, 4-bit IDs, 16 interrupt sources.
  localparam int unsigned DataW = 32;
  localparam int unsigned StrbW = DataW / 8;
  localparam int unsigned IdW = 4;
  localparam int unsigned IrqW = 16;
  localparam int unsigned TcmWords = 2048;
  localparam logic [31:0] ItcmBase = 32'h1000_0000;
  localparam logic [31:0] DtcmBase = 32'h2000_0000;
  // Clocks in ps: core 425 MHz, debug 100 MHz, watchdog 50 MHz
  localparam int unsigned ClkLowPs = 1177;
  localparam int unsigned ClkHighPs = 1176;
  localparam int unsigned DbgHalfPs = 5000;
  localparam int unsigned WdtHalfPs = 10000;
  // Sequence lengths in core cycles
  localparam int unsigned ResetCycles = 8;
  localparam int unsigned ReleaseCycles = 40;
  localparam int unsigned PollCycles = 200;
  localparam int unsigned AxiWaitCycles = 4000;
  localparam logic [1:0] RespOkay = 2'b00;

  // ---------------------------------------------------------------------------------------------
  // Clocks, resets and the ports of ib_top
  // ---------------------------------------------------------------------------------------------
  logic                clk;
  logic                dbg_clk;
  logic                wdt_clk;
  logic                rst_n;
  logic                fetch_enable;
  // AXI4 instruction master (answered by nothing: the I-cache is not built)
  logic [IdW-1:0]      iaxi_arid;
  logic [31:0]         iaxi_araddr;
  logic [7:0]          iaxi_arlen;
  logic [2:0]          iaxi_arsize;
  logic [1:0]          iaxi_arburst;
  logic                iaxi_arlock;
  logic [3:0]          iaxi_arcache;
  logic [2:0]          iaxi_arprot;
  logic [3:0]          iaxi_arqos;
  logic                iaxi_arvalid;
  logic                iaxi_rready;
  // AXI4 data master (answered by nothing: the D-cache is not built)
  logic [IdW-1:0]      daxi_awid;
  logic [31:0]         daxi_awaddr;
  logic [7:0]          daxi_awlen;
  logic [2:0]          daxi_awsize;
  logic [1:0]          daxi_awburst;
  logic                daxi_awlock;
  logic [3:0]          daxi_awcache;
  logic [2:0]          daxi_awprot;
  logic [3:0]          daxi_awqos;
  logic                daxi_awvalid;
  logic [DataW-1:0]    daxi_wdata;
  logic [StrbW-1:0]    daxi_wstrb;
  logic                daxi_wlast;
  logic                daxi_wvalid;
  logic                daxi_bready;
  logic [IdW-1:0]      daxi_arid;
  logic [31:0]         daxi_araddr;
  logic [7:0]          daxi_arlen;
  logic [2:0]          daxi_arsize;
  logic [1:0]          daxi_arburst;
  logic                daxi_arlock;
  logic [3:0]          daxi_arcache;
  logic [2:0]          daxi_arprot;
  logic [3:0]          daxi_arqos;
  logic                daxi_arvalid;
  logic                daxi_rready;
  // AXI4 slave port (driven by this bench)
  logic [31:0]         saxi_awaddr;
  logic                saxi_awvalid;
  logic                saxi_awready;
  logic [DataW-1:0]    saxi_wdata;
  logic [StrbW-1:0]    saxi_wstrb;
  logic                saxi_wvalid;
  logic                saxi_wready;
  logic [IdW-1:0]      saxi_bid;
  logic [1:0]          saxi_bresp;
  logic                saxi_bvalid;
  logic [31:0]         saxi_araddr;
  logic                saxi_arvalid;
  logic                saxi_arready;
  logic [IdW-1:0]      saxi_rid;
  logic [DataW-1:0]    saxi_rdata;
  logic [1:0]          saxi_rresp;
  logic                saxi_rlast;
  logic                saxi_rvalid;
  // Peripheral port (reads answer zero)
  logic                pp_rd;
  logic                pp_wr;
  logic [31:0]         pp_addr;
  logic [3:0]          pp_be;
  logic [31:0]         pp_wdata;
  // APB4 debug port (idle)
  logic                dbg_pready;
  logic [31:0]         dbg_prdata;
  logic                dbg_pslverr;
  // Faults
  logic                fault;
  logic                fault_fatal;
  logic                safe_state;

  initial begin
    clk = 1'b0;
    forever begin
      #(ClkLowPs) clk = 1'b1;
      #(ClkHighPs) clk = 1'b0;
    end
  end

  initial begin
    dbg_clk = 1'b0;
    forever #(DbgHalfPs) dbg_clk = ~dbg_clk;
  end

  initial begin
    wdt_clk = 1'b0;
    forever #(WdtHalfPs) wdt_clk = ~wdt_clk;
  end

  ib_top dut (
    // clocks and resets
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .por_rst_ni    (rst_n),
    .dbg_clk_i     (dbg_clk),
    .dbg_rst_ni    (rst_n),
    .wdt_clk_i     (wdt_clk),
    .wdt_rst_ni    (rst_n),
    // boot and identity
    .fetch_enable_i(fetch_enable),
    .boot_addr_i   (ItcmBase),
    .hart_id_i     (32'h0),
    // AXI4 instruction master
    .iaxi_arid_o   (iaxi_arid),
    .iaxi_araddr_o (iaxi_araddr),
    .iaxi_arlen_o  (iaxi_arlen),
    .iaxi_arsize_o (iaxi_arsize),
    .iaxi_arburst_o(iaxi_arburst),
    .iaxi_arlock_o (iaxi_arlock),
    .iaxi_arcache_o(iaxi_arcache),
    .iaxi_arprot_o (iaxi_arprot),
    .iaxi_arqos_o  (iaxi_arqos),
    .iaxi_arvalid_o(iaxi_arvalid),
    .iaxi_arready_i(1'b0),
    .iaxi_rid_i    ('0),
    .iaxi_rdata_i  ('0),
    .iaxi_rresp_i  (2'b00),
    .iaxi_rlast_i  (1'b0),
    .iaxi_rvalid_i (1'b0),
    .iaxi_rready_o (iaxi_rready),
    // AXI4 data master
    .daxi_awid_o   (daxi_awid),
    .daxi_awaddr_o (daxi_awaddr),
    .daxi_awlen_o  (daxi_awlen),
    .daxi_awsize_o (daxi_awsize),
    .daxi_awburst_o(daxi_awburst),
    .daxi_awlock_o (daxi_awlock),
    .daxi_awcache_o(daxi_awcache),
    .daxi_awprot_o (daxi_awprot),
    .daxi_awqos_o  (daxi_awqos),
    .daxi_awvalid_o(daxi_awvalid),
    .daxi_awready_i(1'b0),
    .daxi_wdata_o  (daxi_wdata),
    .daxi_wstrb_o  (daxi_wstrb),
    .daxi_wlast_o  (daxi_wlast),
    .daxi_wvalid_o (daxi_wvalid),
    .daxi_wready_i (1'b0),
    .daxi_bid_i    ('0),
    .daxi_bresp_i  (2'b00),
    .daxi_bvalid_i (1'b0),
    .daxi_bready_o (daxi_bready),
    .daxi_arid_o   (daxi_arid),
    .daxi_araddr_o (daxi_araddr),
    .daxi_arlen_o  (daxi_arlen),
    .daxi_arsize_o (daxi_arsize),
    .daxi_arburst_o(daxi_arburst),
    .daxi_arlock_o (daxi_arlock),
    .daxi_arcache_o(daxi_arcache),
    .daxi_arprot_o (daxi_arprot),
    .daxi_arqos_o  (daxi_arqos),
    .daxi_arvalid_o(daxi_arvalid),
    .daxi_arready_i(1'b0),
    .daxi_rid_i    ('0),
    .daxi_rdata_i  ('0),
    .daxi_rresp_i  (2'b00),
    .daxi_rlast_i  (1'b0),
    .daxi_rvalid_i (1'b0),
    .daxi_rready_o (daxi_rready),
    // AXI4 slave port: single-beat INCR transfers of the full data width, ID 0
    .saxi_awid_i   ('0),
    .saxi_awaddr_i (saxi_awaddr),
    .saxi_awlen_i  (8'd0),
    .saxi_awsize_i (3'd2),
    .saxi_awburst_i(2'b01),
    .saxi_awlock_i (1'b0),
    .saxi_awcache_i(4'd0),
    .saxi_awprot_i (3'd0),
    .saxi_awqos_i  (4'd0),
    .saxi_awvalid_i(saxi_awvalid),
    .saxi_awready_o(saxi_awready),
    .saxi_wdata_i  (saxi_wdata),
    .saxi_wstrb_i  (saxi_wstrb),
    .saxi_wlast_i  (1'b1),
    .saxi_wvalid_i (saxi_wvalid),
    .saxi_wready_o (saxi_wready),
    .saxi_bid_o    (saxi_bid),
    .saxi_bresp_o  (saxi_bresp),
    .saxi_bvalid_o (saxi_bvalid),
    .saxi_bready_i (1'b1),
    .saxi_arid_i   ('0),
    .saxi_araddr_i (saxi_araddr),
    .saxi_arlen_i  (8'd0),
    .saxi_arsize_i (3'd2),
    .saxi_arburst_i(2'b01),
    .saxi_arlock_i (1'b0),
    .saxi_arcache_i(4'd0),
    .saxi_arprot_i (3'd0),
    .saxi_arqos_i  (4'd0),
    .saxi_arvalid_i(saxi_arvalid),
    .saxi_arready_o(saxi_arready),
    .saxi_rid_o    (saxi_rid),
    .saxi_rdata_o  (saxi_rdata),
    .saxi_rresp_o  (saxi_rresp),
    .saxi_rlast_o  (saxi_rlast),
    .saxi_rvalid_o (saxi_rvalid),
    .saxi_rready_i (1'b1),
    // peripheral port
    .pp_rd_o       (pp_rd),
    .pp_wr_o       (pp_wr),
    .pp_addr_o     (pp_addr),
    .pp_be_o       (pp_be),
    .pp_wdata_o    (pp_wdata),
    .pp_rdata_i    (32'h0),
    .pp_ready_i    (1'b1),
    .pp_err_i      (1'b0),
    // APB4 debug port
    .dbg_psel_i    (1'b0),
    .dbg_penable_i (1'b0),
    .dbg_pwrite_i  (1'b0),
    .dbg_paddr_i   (12'h0),
    .dbg_pwdata_i  (32'h0),
    .dbg_pstrb_i   (4'h0),
    .dbg_pprot_i   (3'h0),
    .dbg_pready_o  (dbg_pready),
    .dbg_prdata_o  (dbg_prdata),
    .dbg_pslverr_o (dbg_pslverr),
    .dbg_ndmreset_o(),
    .dbg_disable_i (1'b0),
    .dbg_auth_i    (1'b1),
    // interrupts
    .irq_i         ({IrqW{1'b0}}),
    .nmi_i         (1'b0),
    // faults
    .fault_o       (fault),
    .fault_fatal_o (fault_fatal),
    .safe_state_o  (safe_state)
  );

  // ---------------------------------------------------------------------------------------------
  // Control outputs: known from ReleaseCycles after the reset release on, in every cycle
  // ---------------------------------------------------------------------------------------------
  logic [18:0] control_out;
  logic        check_known;
  int unsigned x_cycles;
  string       name;

  assign control_out = {
    iaxi_arvalid,
    iaxi_rready,
    daxi_awvalid,
    daxi_wvalid,
    daxi_bready,
    daxi_arvalid,
    daxi_rready,
    saxi_awready,
    saxi_wready,
    saxi_bvalid,
    saxi_arready,
    saxi_rvalid,
    pp_rd,
    pp_wr,
    dbg_pready,
    dbg_pslverr,
    fault,
    fault_fatal,
    safe_state
  };

  // A payload is checked while its valid is high.
  logic control_x;
  logic pp_x;
  logic rdata_x;
  assign control_x = $isunknown(control_out);
  assign pp_x = pp_wr && $isunknown({pp_addr, pp_be});
  assign rdata_x = saxi_rvalid && $isunknown({saxi_rdata, saxi_rresp});

  always @(negedge clk) begin
    if (check_known && (control_x || pp_x || rdata_x)) begin
      if (x_cycles == 0) begin
        $display("ib_tb_netlist: unknown output at %0t ps: control %b, pp %b %h %h, r %b %h %h",
                 $time, control_out, pp_wr, pp_addr, pp_be, saxi_rvalid, saxi_rdata, saxi_rresp);
      end
      x_cycles <= x_cycles + 1;
    end
  end

  // Outputs of units that are not built yet, and payloads this bench does not look at.
  // verilator lint_off UNUSEDSIGNAL
  logic unused_outputs;
  assign unused_outputs = ^{
    iaxi_arid, iaxi_araddr, iaxi_arlen, iaxi_arsize, iaxi_arburst, iaxi_arlock, iaxi_arcache,
    iaxi_arprot, iaxi_arqos, daxi_awid, daxi_awaddr, daxi_awlen, daxi_awsize, daxi_awburst,
    daxi_awlock, daxi_awcache, daxi_awprot, daxi_awqos, daxi_wdata, daxi_wstrb, daxi_wlast,
    daxi_arid, daxi_araddr, daxi_arlen, daxi_arsize, daxi_arburst, daxi_arlock, daxi_arcache,
    daxi_arprot, daxi_arqos, saxi_bid, saxi_rid, saxi_rlast, pp_wdata, dbg_prdata
  };
  // verilator lint_on UNUSEDSIGNAL

  // ---------------------------------------------------------------------------------------------
  // AXI slave port accesses
  // ---------------------------------------------------------------------------------------------
  // The bench drives 1 ps after a rising edge and samples the netlist's outputs at the falling
  // edge, when the zero-delay netlist has settled; a handshake then completes at the next
  // rising edge.
  task automatic axi_write(input logic [31:0] addr, input logic [31:0] data, output bit ok);
    int unsigned waited;
    bit aw_done;
    bit w_done;
    bit aw_hs;
    bit w_hs;
    saxi_awaddr = addr;
    saxi_wdata = data;
    saxi_wstrb = '1;
    saxi_awvalid = 1'b1;
    saxi_wvalid = 1'b1;
    aw_done = 1'b0;
    w_done = 1'b0;
    waited = 0;
    while (!(aw_done && w_done) && waited < AxiWaitCycles) begin
      @(negedge clk);
      aw_hs = saxi_awvalid && saxi_awready === 1'b1;
      w_hs = saxi_wvalid && saxi_wready === 1'b1;
      @(posedge clk);
      #1;
      if (aw_hs) aw_done = 1'b1;
      if (w_hs) w_done = 1'b1;
      if (aw_done) saxi_awvalid = 1'b0;
      if (w_done) saxi_wvalid = 1'b0;
      waited = waited + 1;
    end
    ok = 1'b0;
    while (waited < AxiWaitCycles) begin
      @(negedge clk);
      waited = waited + 1;
      if (saxi_bvalid === 1'b1) begin
        ok = saxi_bresp === RespOkay;
        break;
      end
    end
    @(posedge clk);
    #1;
  endtask

  task automatic axi_read(input logic [31:0] addr, output logic [31:0] data, output bit ok);
    int unsigned waited;
    bit ar_hs;
    saxi_araddr = addr;
    saxi_arvalid = 1'b1;
    waited = 0;
    ar_hs = 1'b0;
    while (!ar_hs && waited < AxiWaitCycles) begin
      @(negedge clk);
      ar_hs = saxi_arready === 1'b1;
      @(posedge clk);
      #1;
      waited = waited + 1;
    end
    saxi_arvalid = 1'b0;
    ok = 1'b0;
    data = 'x;
    while (waited < AxiWaitCycles) begin
      @(negedge clk);
      waited = waited + 1;
      if (saxi_rvalid === 1'b1) begin
        data = saxi_rdata;
        ok = saxi_rresp === RespOkay;
        break;
      end
    end
    @(posedge clk);
    #1;
  endtask

  // ---------------------------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------------------------
  logic [31:0] itcm_image[TcmWords];
  logic [31:0] dtcm_image[TcmWords];
  string       itcm_file;
  string       dtcm_file;
  logic [31:0] tohost_addr;
  int unsigned max_cycles;
  int unsigned words;
  int unsigned cycles;
  logic [31:0] tohost;
  bit          ok;
  string       failure;

  initial begin
    rst_n = 1'b0;
    fetch_enable = 1'b0;
    saxi_awvalid = 1'b0;
    saxi_wvalid = 1'b0;
    saxi_arvalid = 1'b0;
    saxi_awaddr = '0;
    saxi_wdata = '0;
    saxi_wstrb = '0;
    saxi_araddr = '0;
    check_known = 1'b0;
    x_cycles = 0;
    failure = "";
    if (!$value$plusargs("name=%s", name)) name = "reset";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 200000;
    for (int unsigned i = 0; i < TcmWords; i++) begin
      itcm_image[i] = 32'hxxxx_xxxx;
      dtcm_image[i] = 32'hxxxx_xxxx;
    end
    if ($value$plusargs("itcm=%s", itcm_file)) $readmemh(itcm_file, itcm_image);
    if ($value$plusargs("dtcm=%s", dtcm_file)) $readmemh(dtcm_file, dtcm_image);
    if (!$value$plusargs("tohost=%h", tohost_addr)) tohost_addr = '0;

    // 1. Reset from X
    @(negedge clk);
    // The data outputs show that the netlist starts unknown.
    $display("ib_tb_netlist: in reset: control outputs %b, saxi_rdata %h, pp_addr %h", control_out,
             saxi_rdata, pp_addr);
    repeat (ResetCycles) @(posedge clk);
    #1;
    rst_n = 1'b1;
    repeat (ReleaseCycles) @(posedge clk);
    #1;
    check_known = 1'b1;
    if ($isunknown(control_out)) failure = "control output unknown after reset";

    // 2. Program: load both images, start the core, poll tohost
    if (failure == "" && itcm_file != "") begin
      words = 0;
      for (int unsigned i = 0; i < TcmWords && failure == ""; i++) begin
        if (!$isunknown(itcm_image[i])) begin
          axi_write(ItcmBase + 4 * i, itcm_image[i], ok);
          if (!ok) failure = $sformatf("ITCM write at word %0d not completed with OKAY", i);
          words = words + 1;
        end
      end
      for (int unsigned i = 0; i < TcmWords && failure == ""; i++) begin
        if (!$isunknown(dtcm_image[i])) begin
          axi_write(DtcmBase + 4 * i, dtcm_image[i], ok);
          if (!ok) failure = $sformatf("DTCM write at word %0d not completed with OKAY", i);
          words = words + 1;
        end
      end
      $display("ib_tb_netlist: %0d words loaded at %0t ps", words, $time);
      fetch_enable = 1'b1;
      cycles = 0;
      tohost = '0;
      while (failure == "" && tohost[0] !== 1'b1 && cycles < max_cycles) begin
        repeat (PollCycles) @(posedge clk);
        #1;
        cycles = cycles + PollCycles;
        axi_read(tohost_addr, tohost, ok);
        if (!ok) failure = "tohost read not completed with OKAY";
      end
      if (failure == "" && tohost[0] !== 1'b1) begin
        failure = $sformatf("no tohost write within %0d cycles", max_cycles);
      end
      if (failure == "" && tohost !== 32'h1) begin
        failure = $sformatf("test code %0d (tohost 0x%h)", tohost >> 1, tohost);
      end
      $display("ib_tb_netlist: program ended after about %0d cycles", cycles);
    end else begin
      repeat (PollCycles) @(posedge clk);
    end

    if (failure == "" && x_cycles != 0) begin
      failure = $sformatf("control output unknown in %0d cycles", x_cycles);
    end
    if (failure == "") $display("PASS netlist_%s", name);
    else $display("FAIL netlist_%s (%s)", name, failure);
    $finish;
  end

endmodule
