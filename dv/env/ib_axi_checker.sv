// ib_axi_checker: the AXI4 rules that a memory agent can see on the DUT's side of one master
// port (or a host agent on its own side of the DUT's slave port), checked at every clock edge
// (sample(), called by the agent). The reset is the interface's (ARESETn: the power-on reset
// of the masters); a core reset alone is not an AXI reset, and every handshake in flight must
// complete through it. From the AXI4 specification: no ARVALID, AWVALID or WVALID at any clock
// edge while reset is asserted (also the first one after an asynchronous assertion) and none
// unknown; a VALID, once high, stays high with its payload stable until its READY; AxBURST not
// reserved, AxSIZE not wider than the data bus, an INCR burst inside one 4 KiB page, a WRAP
// burst of 2, 4, 8 or 16 beats at an address aligned to AxSIZE, a FIXED burst of at most 16
// beats; AxCACHE one of the memory types the specification defines (a non-modifiable one has no
// allocate bit); no more outstanding reads than the configuration allows (AxiMaxReads). With
// attributes set (the DUT's masters), the documented attributes (doc/icache.rst, AXI4
// instruction master; doc/dcache.rst, AXI4 data master): AxLOCK 0 and AxQOS 0; ARCACHE 1111 and
// ARPROT[2] 1 on the instruction master; on the data master AxCACHE by region (Memory 1111,
// Uncached memory 0011, Device 0000 for reads and 0001 for writes), AxPROT[2] 0 and AWPROT 001
// for a write-back; AxPROT[1] 0 (secure) everywhere. W beats against their burst (WLAST on the
// last beat only, no WSTRB outside the active lanes) are checked by the memory agent, which
// pairs them with their address. A read-only master (the instruction master) has no write
// channels to check.
class ib_axi_checker;
  string           name;
  int unsigned     data_bytes;
  int unsigned     max_reads;
  bit              read_only;
  int unsigned     errors;
  string           first_error;
  longint unsigned bursts_checked;
  string           messages[$];  // every rule broken, in order

  // Request channels: valid without ready in the previous cycle, and the payload then
  bit              ar_pending;
  bit [3:0]        ar_id;
  bit [31:0]       ar_addr;
  bit [7:0]        ar_len;
  bit [2:0]        ar_size;
  bit [1:0]        ar_burst;
  bit              aw_pending;
  bit [3:0]        aw_id;
  bit [31:0]       aw_addr;
  bit [7:0]        aw_len;
  bit [2:0]        aw_size;
  bit [1:0]        aw_burst;
  bit              w_pending;
  bit [63:0]       w_data;
  bit [7:0]        w_strb;
  bit              w_last;
  int unsigned     reads_outstanding;
  int unsigned     reset_edges;      // consecutive sampled edges in reset
  longint unsigned edges;            // sampled edges since time zero
  bit              attributes;       // check the DUT masters' documented AxCACHE, AxPROT...
  localparam bit [31:0] MemBase = 32'h8000_0000;
  localparam bit [31:0] MemBytes = 32'h4000_0000;
  localparam bit [31:0] UncachedBase = 32'hC000_0000;
  localparam bit [31:0] UncachedBytes = 32'h4000_0000;
  localparam bit [31:0] DeviceBase = 32'h6000_0000;
  localparam bit [31:0] DeviceBytes = 32'h2000_0000;

  function new(string name, int unsigned data_bytes, int unsigned max_reads, bit read_only);
    this.name = name;
    this.data_bytes = data_bytes;
    this.max_reads = max_reads;
    this.read_only = read_only;
    errors = 0;
    first_error = "";
    bursts_checked = 0;
    edges = 0;
    reset_edges = 0;
    attributes = 1'b1;
    reset();
  endfunction

  function void reset();
    ar_pending = 1'b0;
    aw_pending = 1'b0;
    w_pending = 1'b0;
    reads_outstanding = 0;
  endfunction

  function void error(string msg);
    messages.push_back(msg);
    errors++;
    if (errors == 1) first_error = $sformatf("%s: AXI4 rule: %s", name, msg);
    $display("[%0t] %s: ERROR AXI4 rule: %s", $time, name, msg);
  endfunction

  // The legality of one burst's address-channel fields.
  function void check_burst(string ch, bit [31:0] addr, bit [7:0] len, bit [2:0] size,
                            bit [1:0] burst);
    int unsigned beats;
    int unsigned bytes;
    beats = int'(len) + 1;
    bytes = 1 << size;
    bursts_checked++;
    if (bytes > data_bytes) error($sformatf("%sSIZE %0d is wider than the bus", ch, size));
    if (burst == ib_axi_txn::BurstFixed && beats > 16) begin
      error($sformatf("FIXED %s burst of %0d beats", ch, beats));
    end
    if (burst == ib_axi_txn::BurstIncr &&
        ((addr & ~(bytes - 1)) & 32'hfff) + beats * bytes > 32'h1000) begin
      error($sformatf(
            "INCR %s burst at 0x%08x, %0d beats of %0d bytes, crosses a 4 KiB page",
            ch,
            addr,
            beats,
            bytes
            ));
    end
    if (burst == ib_axi_txn::BurstWrap) begin
      if (!(beats inside {2, 4, 8, 16})) error($sformatf("WRAP %s burst of %0d beats", ch, beats));
      if ((addr & (bytes - 1)) != 0) begin
        error($sformatf("WRAP %s burst at 0x%08x not aligned to its size %0d", ch, addr, bytes));
      end
    end
    if (burst == 2'b11) error($sformatf("%sBURST 3 is reserved", ch));
  endfunction

  // The attributes of one address handshake: AXI4's memory types, then the documented values.
  function void check_attributes(string ch, bit [31:0] addr, bit lock, bit [3:0] cache,
                                 bit [2:0] prot, bit [3:0] qos);
    bit write;
    bit [3:0] want;
    write = ch == "AW";
    if (!cache[1] && cache[3:2] != 2'b00) begin
      error($sformatf("%sCACHE %4b at 0x%08x is no AXI4 memory type", ch, cache, addr));
    end
    if (!attributes) return;
    if (lock)
      error($sformatf("%sLOCK 1 at 0x%08x: the masters issue no exclusive access", ch, addr));
    if (qos != 4'h0) error($sformatf("%sQOS %0d at 0x%08x, documented 0", ch, qos, addr));
    if (prot[1])
      error($sformatf("%sPROT %3b at 0x%08x: non-secure, documented secure", ch, prot, addr));
    if (read_only) begin
      if (cache != 4'b1111) error($sformatf("ARCACHE %4b at 0x%08x, documented 1111", cache, addr));
      if (!prot[2]) error($sformatf("ARPROT %3b at 0x%08x: not an instruction access", prot, addr));
      return;
    end
    if (prot[2]) error($sformatf("%sPROT %3b at 0x%08x: an instruction access", ch, prot, addr));
    if (addr - MemBase < MemBytes) want = 4'b1111;
    else if (addr - UncachedBase < UncachedBytes) want = 4'b0011;
    else if (addr - DeviceBase < DeviceBytes) want = write ? 4'b0001 : 4'b0000;
    else return;
    if (cache != want) begin
      error($sformatf("%sCACHE %4b at 0x%08x, documented %4b", ch, cache, addr, want));
    end
    if (write && want == 4'b1111 && prot != 3'b001) begin
      error($sformatf("AWPROT %3b of the write-back at 0x%08x, documented 001", prot, addr));
    end
  endfunction

  // One clock edge of the interface's sampled values.
  function void sample (virtual ib_axi_if vif);
    edges++;
    if (!vif.mon_cb.rst_ni) begin
      // At every edge in reset but the very first of the run: a reset low from time zero may
      // have no falling edge, so the flops take their reset values at the first clock edge.
      if (edges > 1) begin
        if (vif.mon_cb.arvalid === 1'b1) error("ARVALID high during reset");
        if (!read_only && (vif.mon_cb.awvalid === 1'b1 || vif.mon_cb.wvalid === 1'b1)) begin
          error("AWVALID or WVALID high during reset");
        end
      end
      reset_edges++;
      reset();
      return;
    end
    reset_edges = 0;
    if ($isunknown(vif.mon_cb.arvalid)) error("ARVALID unknown");
    // Read address
    if (ar_pending) begin
      if (vif.mon_cb.arvalid !== 1'b1) error("ARVALID dropped before ARREADY");
      else if (vif.mon_cb.arid != ar_id || vif.mon_cb.araddr != ar_addr ||
               vif.mon_cb.arlen != ar_len || vif.mon_cb.arsize != ar_size ||
               vif.mon_cb.arburst != ar_burst) begin
        error("AR payload changed while ARVALID waited for ARREADY");
      end
    end else if (vif.mon_cb.arvalid === 1'b1) begin
      check_burst("AR", vif.mon_cb.araddr, vif.mon_cb.arlen, vif.mon_cb.arsize, vif.mon_cb.arburst);
      check_attributes("AR", vif.mon_cb.araddr, vif.mon_cb.arlock, vif.mon_cb.arcache,
                       vif.mon_cb.arprot, vif.mon_cb.arqos);
    end
    ar_pending = vif.mon_cb.arvalid === 1'b1 && vif.mon_cb.arready !== 1'b1;
    ar_id = vif.mon_cb.arid;
    ar_addr = vif.mon_cb.araddr;
    ar_len = vif.mon_cb.arlen;
    ar_size = vif.mon_cb.arsize;
    ar_burst = vif.mon_cb.arburst;
    if (vif.mon_cb.arvalid === 1'b1 && vif.mon_cb.arready === 1'b1) begin
      reads_outstanding++;
      if (reads_outstanding > max_reads) begin
        error($sformatf("%0d reads outstanding, more than %0d", reads_outstanding, max_reads));
      end
    end
    if (vif.mon_cb.rvalid === 1'b1 && vif.mon_cb.rready === 1'b1 && vif.mon_cb.rlast === 1'b1 &&
        reads_outstanding > 0) begin
      reads_outstanding--;
    end
    if (read_only) return;
    if ($isunknown(vif.mon_cb.awvalid) || $isunknown(vif.mon_cb.wvalid)) begin
      error("AWVALID or WVALID unknown");
    end
    // Write address
    if (aw_pending) begin
      if (vif.mon_cb.awvalid !== 1'b1) error("AWVALID dropped before AWREADY");
      else if (vif.mon_cb.awid != aw_id || vif.mon_cb.awaddr != aw_addr ||
               vif.mon_cb.awlen != aw_len || vif.mon_cb.awsize != aw_size ||
               vif.mon_cb.awburst != aw_burst) begin
        error("AW payload changed while AWVALID waited for AWREADY");
      end
    end else if (vif.mon_cb.awvalid === 1'b1) begin
      check_burst("AW", vif.mon_cb.awaddr, vif.mon_cb.awlen, vif.mon_cb.awsize, vif.mon_cb.awburst);
      check_attributes("AW", vif.mon_cb.awaddr, vif.mon_cb.awlock, vif.mon_cb.awcache,
                       vif.mon_cb.awprot, vif.mon_cb.awqos);
    end
    aw_pending = vif.mon_cb.awvalid === 1'b1 && vif.mon_cb.awready !== 1'b1;
    aw_id = vif.mon_cb.awid;
    aw_addr = vif.mon_cb.awaddr;
    aw_len = vif.mon_cb.awlen;
    aw_size = vif.mon_cb.awsize;
    aw_burst = vif.mon_cb.awburst;
    // Write data
    if (w_pending) begin
      if (vif.mon_cb.wvalid !== 1'b1) error("WVALID dropped before WREADY");
      else if (vif.mon_cb.wdata != w_data || vif.mon_cb.wstrb != w_strb ||
               vif.mon_cb.wlast != w_last) begin
        error("W payload changed while WVALID waited for WREADY");
      end
    end
    w_pending = vif.mon_cb.wvalid === 1'b1 && vif.mon_cb.wready !== 1'b1;
    w_data = vif.mon_cb.wdata;
    w_strb = vif.mon_cb.wstrb;
    w_last = vif.mon_cb.wlast;
  endfunction
endclass
