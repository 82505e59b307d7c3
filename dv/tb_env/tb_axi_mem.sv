// tb_axi_mem: the test bench's AXI memory agent (ib_axi_mem_agent over ib_mem_image) and its
// AXI4 checker (ib_axi_checker), driven by a small master in this module, before the caches
// give them traffic at the top level. Checked: INCR and WRAP read data at the AXI4 beat
// addresses of the image, RLAST on the last beat only, responses of different IDs reordered
// while one ID stays in order, a write with strobes into the image, each injected error
// (SLVERR on a read, DECERR on a write that then writes nothing, no response while another ID
// is still answered, a response exactly at its programmed latency), no error from the agent or
// its checker on legal traffic, and the checker's report of four planted violations (ARVALID
// dropped before ARREADY, an INCR burst across 4 KiB, a WRAP burst of 3 beats, AWVALID during
// reset). Prints "PASS tb_axi_mem" or "FAIL tb_axi_mem: <first failure>".

module tb_axi_mem;
  import tb_axi_mem_pkg::*;

  localparam int unsigned DataBytes = 8;
  localparam bit [31:0] MemBase = 32'h8000_0000;
  localparam bit [31:0] UncBase = 32'hC000_0000;
  localparam int unsigned Timeout = 2000;

  logic clk;
  logic rst_n;
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  ib_axi_if u_if (
    .clk_i (clk),
    .rst_ni(rst_n)
  );

  ib_tb_cfg        cfg;
  ib_mem_image     image;
  ib_axi_mem_agent agent;
  ib_axi_checker   probe_chk;
  string           first_fail;
  int unsigned     fails;
  longint unsigned cyc;

  // R beats seen by the master, in order
  bit [3:0]        r_id[$];
  bit [63:0]       r_data[$];
  bit [1:0]        r_resp[$];
  bit              r_last[$];
  longint unsigned r_cycle[$];
  // B responses
  bit [3:0]        b_id[$];
  bit [1:0]        b_resp[$];

  function void fail(string msg);
    fails++;
    if (fails == 1) first_fail = msg;
    $display("[%0t] tb_axi_mem: ERROR %s", $time, msg);
  endfunction

  // The master's response channels: always ready, every beat recorded.
  initial begin
    cyc = 0;
    forever begin
      @(u_if.mon_cb);
      cyc++;
      probe_chk.sample(u_if);
      if (u_if.mon_cb.rvalid && u_if.mon_cb.rready) begin
        r_id.push_back(u_if.mon_cb.rid);
        r_data.push_back(u_if.mon_cb.rdata);
        r_resp.push_back(u_if.mon_cb.rresp);
        r_last.push_back(u_if.mon_cb.rlast);
        r_cycle.push_back(cyc);
      end
      if (u_if.mon_cb.bvalid && u_if.mon_cb.bready) begin
        b_id.push_back(u_if.mon_cb.bid);
        b_resp.push_back(u_if.mon_cb.bresp);
      end
    end
  end

  task automatic idle_master();
    u_if.arvalid <= 1'b0;
    u_if.awvalid <= 1'b0;
    u_if.wvalid <= 1'b0;
    u_if.rready <= 1'b1;
    u_if.bready <= 1'b1;
  endtask

  // One AR handshake; with keep, ARVALID stays high for the next request of a back-to-back run
  // (the caller drops it after the last one).
  task automatic read_addr(bit [3:0] id, bit [31:0] addr, bit [7:0] len, bit [1:0] burst,
                           bit keep = 1'b0);
    u_if.arid <= id;
    u_if.araddr <= addr;
    u_if.arlen <= len;
    u_if.arsize <= 3'd3;
    u_if.arburst <= burst;
    u_if.arvalid <= 1'b1;
    do @(u_if.mon_cb); while (!u_if.mon_cb.arready);
    if (!keep) u_if.arvalid <= 1'b0;
  endtask

  // One write burst: AW, then the W beats (full strobes unless strb0 for the first beat).
  task automatic write_burst(bit [3:0] id, bit [31:0] addr, bit [7:0] len, bit [63:0] data[$],
                             bit [7:0] strb0);
    u_if.awid <= id;
    u_if.awaddr <= addr;
    u_if.awlen <= len;
    u_if.awsize <= 3'd3;
    u_if.awburst <= ib_axi_txn::BurstIncr;
    u_if.awvalid <= 1'b1;
    do @(u_if.mon_cb); while (!u_if.mon_cb.awready);
    u_if.awvalid <= 1'b0;
    for (int n = 0; n <= int'(len); n++) begin
      u_if.wdata <= data[n];
      u_if.wstrb <= (n == 0) ? strb0 : 8'hff;
      u_if.wlast <= (n == int'(len));
      u_if.wvalid <= 1'b1;
      do @(u_if.mon_cb); while (!u_if.mon_cb.wready);
    end
    u_if.wvalid <= 1'b0;
  endtask

  task automatic wait_r(int unsigned beats);
    int unsigned n;
    n = 0;
    while (r_id.size() < beats && n < Timeout) begin
      @(u_if.mon_cb);
      n++;
    end
    if (r_id.size() < beats) begin
      fail($sformatf(
           "%0d of %0d read beats arrived (%0d reads pending in the agent, checker bursts %0d)",
           r_id.size(),
           beats,
           agent.rd_pending.size(),
           probe_chk.bursts_checked
           ));
    end
  endtask

  task automatic wait_b(int unsigned count);
    int unsigned n;
    n = 0;
    while (b_id.size() < count && n < Timeout) begin
      @(u_if.mon_cb);
      n++;
    end
    if (b_id.size() < count)
      fail($sformatf("%0d of %0d write responses arrived", b_id.size(), count));
  endtask

  function void clear_responses();
    r_id.delete();
    r_data.delete();
    r_resp.delete();
    r_last.delete();
    r_cycle.delete();
    b_id.delete();
    b_resp.delete();
  endfunction

  function bit reported(string text);
    foreach (probe_chk.messages[i]) begin
      string m;
      m = probe_chk.messages[i];
      for (int k = 0; k + text.len() <= m.len(); k++) begin
        if (m.substr(k, k + text.len() - 1) == text) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // One cycle of ARVALID with a request, then two idle cycles; the checker must report text.
  task automatic plant_ar(bit [31:0] addr, bit [7:0] len, bit [1:0] burst, string text);
    u_if.arid <= 4'd1;
    u_if.araddr <= addr;
    u_if.arlen <= len;
    u_if.arsize <= 3'd3;
    u_if.arburst <= burst;
    u_if.arvalid <= 1'b1;
    @(u_if.mon_cb);
    u_if.arvalid <= 1'b0;
    repeat (2) @(u_if.mon_cb);
    if (!reported(text)) fail($sformatf("planted violation not reported: %s", text));
  endtask

  // The expected beat n of a read burst at addr (64-bit beats), from the image.
  function bit [63:0] beat_of(bit [31:0] addr, bit [7:0] len, bit [1:0] burst, int unsigned n);
    ib_axi_txn t;
    bit [31:0] a;
    bit [63:0] v;
    t = new(DataBytes);
    t.addr = addr;
    t.len = len;
    t.size = 3'd3;
    t.burst = burst;
    a = t.beat_addr(n) & ~32'h7;
    for (int b = 0; b < 8; b++) v[8*b+:8] = image.read_byte(a + b);
    return v;
  endfunction

  initial begin
    bit [63:0] wd[$];
    int unsigned beats_of_id[16];
    bit reordered;
    fails = 0;
    first_fail = "";
    cfg = new("tb", 8192, 8192, DataBytes, 16);
    image = new();
    agent = new("memory", u_if, cfg, 1'b0, image);
    probe_chk = new("planted", DataBytes, 4, 1'b0);
    // This bench's master drives no AxLOCK, AxCACHE, AxPROT or AxQOS: the DUT masters'
    // documented attributes are not checked here.
    agent.chk.attributes = 1'b0;
    probe_chk.attributes = 1'b0;
    agent.traffic_allowed = 1'b1;
    for (int unsigned a = 0; a < 8192; a++) begin
      image.write_byte(MemBase + a, 8'(a * 7 + (a >> 8)));
      image.write_byte(UncBase + a, 8'(a * 3 + 1));
    end
    rst_n = 1'b0;
    idle_master();
    agent.run();
    repeat (5) @(u_if.mon_cb);
    rst_n <= 1'b1;
    repeat (2) @(u_if.mon_cb);

    // INCR and WRAP reads: data at the beat addresses, RLAST on the last beat
    read_addr(4'd1, MemBase + 32'h40, 8'd7, ib_axi_txn::BurstIncr);
    wait_r(8);
    foreach (r_data[n]) begin
      if (r_data[n] != beat_of(
          MemBase + 32'h40, 7, ib_axi_txn::BurstIncr, n
        ) || r_resp[n] != 0 || r_last[n] != (n == 7))
        fail($sformatf(
             "INCR read beat %0d: 0x%016x resp %0d last %0d", n, r_data[n], r_resp[n], r_last[n]));
    end
    clear_responses();
    read_addr(4'd2, MemBase + 32'h118, 8'd3, ib_axi_txn::BurstWrap);
    wait_r(4);
    foreach (r_data[n]) begin
      if (r_data[n] != beat_of(
          MemBase + 32'h118, 3, ib_axi_txn::BurstWrap, n
        ) || r_last[n] != (n == 3))
        fail($sformatf("WRAP read beat %0d: 0x%016x", n, r_data[n]));
    end
    clear_responses();

    // Reordering: 40 single-beat reads over 4 IDs; in order per ID, reordered across IDs
    // (at most four outstanding: AxiMaxReads)
    for (int i = 0; i < 40; i++) begin
      read_addr(4'(i % 4), MemBase + 8 * i, 8'd0, ib_axi_txn::BurstIncr, (i % 4) != 3);
      if (i % 4 == 3) wait_r(i + 1);
    end
    reordered = 1'b0;
    foreach (beats_of_id[i]) beats_of_id[i] = 0;
    foreach (r_id[n]) begin
      int unsigned id;
      int unsigned k;
      id = 32'(r_id[n]);
      k = beats_of_id[id];
      // The k-th response of ID id answers read 4 * k + id.
      if (r_data[n] != beat_of(MemBase + 8 * (4 * k + id), 0, ib_axi_txn::BurstIncr, 0))
        fail($sformatf("read %0d of ID %0d out of order or wrong: 0x%016x", k, id, r_data[n]));
      if (n > 0 && r_id[n] < r_id[n-1] && (n % 4) != 0) reordered = 1'b1;
      if (n != 4 * k + id) reordered = 1'b1;
      beats_of_id[id]++;
    end
    if (!reordered) fail("no response of one ID overtook one of another");
    clear_responses();

    // A write with strobes into Uncached memory
    wd = '{64'h1111_2222_3333_4444, 64'h5555_6666_7777_8888};
    write_burst(4'd5, UncBase + 32'h200, 8'd1, wd, 8'h0f);
    wait_b(1);
    if (b_resp[0] != 0) fail($sformatf("write BRESP %0d", b_resp[0]));
    if (image.read_word(
        UncBase + 32'h200
      ) != 32'h3333_4444 || image.read_byte(
        UncBase + 32'h204
      ) != 8'(32'h204 * 3 + 1) || image.read_word(
        UncBase + 32'h20c
      ) != 32'h5555_6666)
      fail("the write with strobes did not reach the image as its strobes say");
    clear_responses();

    // Injected SLVERR on a read (once), then OKAY again
    agent.inject(MemBase + 32'h1000, 32'h100, ib_axi_mem_agent::InjSlvErr, 1);
    read_addr(4'd3, MemBase + 32'h1000, 8'd1, ib_axi_txn::BurstIncr, 1'b1);
    read_addr(4'd3, MemBase + 32'h1000, 8'd0, ib_axi_txn::BurstIncr);
    wait_r(3);
    if (r_resp[0] != 2 || r_resp[1] != 2 || r_resp[2] != 0)
      fail($sformatf("injected SLVERR: responses %0d %0d %0d", r_resp[0], r_resp[1], r_resp[2]));
    clear_responses();

    // Injected DECERR on a write: no byte written
    agent.inject(UncBase + 32'h300, 32'h10, ib_axi_mem_agent::InjDecErr, 1);
    wd = '{64'hdead_beef_dead_beef};
    write_burst(4'd6, UncBase + 32'h300, 8'd0, wd, 8'hff);
    wait_b(1);
    if (b_resp[0] != 3) fail($sformatf("injected DECERR: BRESP %0d", b_resp[0]));
    if (image.read_word(UncBase + 32'h300) == 32'hdead_beef) fail("a DECERR write wrote the image");
    clear_responses();

    // No response for ID 7; ID 8 is still answered
    agent.inject(MemBase + 32'h1800, 32'h8, ib_axi_mem_agent::InjNoResponse, 1);
    read_addr(4'd7, MemBase + 32'h1800, 8'd0, ib_axi_txn::BurstIncr, 1'b1);
    read_addr(4'd8, MemBase + 32'h1808, 8'd0, ib_axi_txn::BurstIncr);
    repeat (300) @(u_if.mon_cb);
    if (r_id.size() != 1 || r_id[0] != 8)
      fail(
        $sformatf(
        "no-response injection: %0d beats, first ID %0d", r_id.size(), r_id.size() > 0 ? r_id[0] : 0
        ));
    clear_responses();

    // A late response: exactly 60 cycles after the address (no back-pressure on R)
    cfg.backpressure = 1'b0;
    agent.inject(MemBase + 32'h1900, 32'h8, ib_axi_mem_agent::InjLate, 1, 60);
    read_addr(4'd9, MemBase + 32'h1900, 8'd0, ib_axi_txn::BurstIncr);
    begin
      longint unsigned issued;
      issued = cyc;
      wait_r(1);
      if (r_cycle.size() == 1 && (r_cycle[0] - issued < 60 || r_cycle[0] - issued > 63))
        fail($sformatf("late response after %0d cycles, not 60", r_cycle[0] - issued));
    end
    cfg.backpressure = 1'b1;
    clear_responses();
    if (agent.errors != 0) fail($sformatf("agent error on legal traffic: %s", agent.first_error));
    if (probe_chk.errors != 0)
      fail($sformatf("checker error on legal traffic: %s", probe_chk.first_error));
    if (probe_chk.bursts_checked < 40) fail("the checker saw too few bursts");

    // Planted violations, seen by the second checker (the agent's own sees them too); ARREADY
    // stays low, so each request is one cycle of ARVALID that drops before its handshake.
    agent.ready_pct = 0;
    repeat (2) @(u_if.mon_cb);
    plant_ar(MemBase, 8'd0, ib_axi_txn::BurstIncr, "ARVALID dropped before ARREADY");
    plant_ar(MemBase + 32'hff8, 8'd1, ib_axi_txn::BurstIncr, "crosses a 4 KiB page");
    plant_ar(MemBase + 32'h100, 8'd2, ib_axi_txn::BurstWrap, "WRAP AR burst of 3 beats");
    rst_n <= 1'b0;
    u_if.awvalid <= 1'b1;
    repeat (2) @(u_if.mon_cb);
    u_if.awvalid <= 1'b0;
    if (!reported("AWVALID or WVALID high during reset"))
      fail("AWVALID during reset was not reported");
    if (fails == 0) $display("PASS tb_axi_mem");
    else $display("FAIL tb_axi_mem: %s", first_fail);
    $finish;
  end
endmodule
