// ib_axi_checker: the AXI4 rules that a memory agent can see on the DUT's side of one master
// port, checked at every clock edge (sample(), called by the agent). From the AXI4
// specification: no ARVALID, AWVALID or WVALID while reset is asserted and none unknown; a
// VALID, once high, stays high with its payload stable until its READY; AxBURST not reserved,
// AxSIZE not wider than the data bus, an INCR burst inside one 4 KiB page, a WRAP burst of 2,
// 4, 8 or 16 beats at an address aligned to AxSIZE, a FIXED burst of at most 16 beats; no more
// outstanding reads than the configuration allows (AxiMaxReads). W beats against their burst
// (WLAST on the last beat only, no WSTRB outside the active lanes) are checked by the agent,
// which pairs them with their address. The write channels of a read-only master (the
// instruction master) are not connected and not checked.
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

  function new(string name, int unsigned data_bytes, int unsigned max_reads, bit read_only);
    this.name = name;
    this.data_bytes = data_bytes;
    this.max_reads = max_reads;
    this.read_only = read_only;
    errors = 0;
    first_error = "";
    bursts_checked = 0;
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

  // One clock edge of the interface's sampled values.
  function void sample (virtual ib_axi_if vif);
    if (!vif.mon_cb.rst_ni) begin
      // From the second edge in reset on: a reset that is low from time zero has no falling
      // edge, so the DUT's flops take their reset values at the first clock edge only.
      if (reset_edges >= 1) begin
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
