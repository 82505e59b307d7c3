// ib_dtcm_wait_monitor: watches the core's DTCM request (dut.dtcm_data_req_valid/ready) and,
// while enabled, records the longest wait of an access: the number of cycles its request was
// valid and not ready before it was granted. The port is the LSU's only path into DTCM (loads,
// store-buffer drains, SC and AMO writes), so every core DTCM access is counted at its grant;
// a wait that spans two requests (a drain refused, then a load presented in its place) is
// counted for the request that is granted. It also checks that the measurement saw DMA
// contention: a core request cycle is contended when the AXI side requests a bank the core's
// word is in (bank = word address modulo TcmBanks; a 64-bit AXI beat asks for the banks of its
// words with an enabled byte, doc/tcm.rst), and an access is contended when any cycle of its
// request, the granted one included, was.
// Load view: the port figure charges the cycles in which a load is held back behind a forced
// store-buffer drain to the drain, so the wait of each DTCM load is also measured from the
// cycle it leaves execute (the LSU presents it then unless a drain holds the port) to the grant
// of a read of its word. A load that needs no read (forwarded from the store buffer), faults
// or is flushed is dropped, not counted.
// Both views count only cycles after the DTCM initializer has written every word: until then
// every request waits (doc/tcm.rst, "Initializer"), outside the specification's bound, which
// applies to an initialized TCM.
class ib_dtcm_wait_monitor;
  localparam bit [3:0] DtcmRegion = 4'h2;  // address bits 31:28 of the DTCM base

  virtual ib_probe_if vif;
  bit                 enabled;
  int unsigned        current;
  bit                 current_contended;
  int unsigned        max_wait;
  longint unsigned    accesses;
  longint unsigned    waited_accesses;
  longint unsigned    waited_reads;       // of those, reads (loads, LR, AMO reads)
  longint unsigned    contended_accesses;
  longint unsigned    contended_cycles;
  longint unsigned    axi_grants;         // AXI-side DTCM grants while enabled
  // Load view
  bit                 load_pending;
  bit [29:0]          load_word;
  int unsigned        load_wait;
  int unsigned        load_max_wait;
  longint unsigned    load_accesses;

  function new(virtual ib_probe_if vif);
    this.vif = vif;
    enabled = 1'b0;
    current = 0;
    current_contended = 1'b0;
    max_wait = 0;
    accesses = 0;
    waited_accesses = 0;
    waited_reads = 0;
    contended_accesses = 0;
    contended_cycles = 0;
    axi_grants = 0;
    load_pending = 1'b0;
    load_word = '0;
    load_wait = 0;
    load_max_wait = 0;
    load_accesses = 0;
  endfunction

  // Whether this cycle grants a read of the pending load's word.
  function bit load_granted();
    return vif.cb.dtcm_req_valid && vif.cb.dtcm_req_ready && !vif.cb.dtcm_req_we &&
        vif.cb.dtcm_req_addr[31:2] == load_word;
  endfunction

  function void load_done();
    if (enabled) begin
      load_accesses++;
      if (load_wait > load_max_wait) load_max_wait = load_wait;
    end
    load_pending = 1'b0;
  endfunction

  function void sample_load();
    if (!vif.cb.core_rst_n || vif.cb.lsu_flush) begin
      load_pending = 1'b0;
      return;
    end
    if (load_pending) begin
      if (load_granted()) load_done();
      else if (vif.cb.dtcm_init_done) load_wait++;
    end
    if (vif.cb.lsu_load_start && vif.cb.lsu_load_addr[31:28] == DtcmRegion) begin
      load_pending = 1'b1;
      load_word = vif.cb.lsu_load_addr[31:2];
      load_wait = 0;
      // Each cycle without the grant, this one included, is a cycle of waiting.
      if (load_granted()) load_done();
      else load_wait = vif.cb.dtcm_init_done ? 1 : 0;
    end
  endfunction

  // The figure: the longest wait in either view.
  function int unsigned worst_wait();
    return (load_max_wait > max_wait) ? load_max_wait : max_wait;
  endfunction

  // Whether the AXI-side request of this cycle asks for the bank of the core's word.
  function bit contended();
    int unsigned banks;
    int unsigned core_bank;
    int unsigned even_bank;
    if (!vif.cb.dtcm_axi_valid) return 1'b0;
    banks = vif.dtcm_banks;
    core_bank = (vif.cb.dtcm_req_addr >> 2) % banks;
    even_bank = ((vif.cb.dtcm_axi_addr >> 2) % banks) & ~32'd1;
    if (vif.cb.dtcm_axi_be[3:0] != 0 && core_bank == even_bank) return 1'b1;
    if (vif.cb.dtcm_axi_be[7:4] != 0 && core_bank == even_bank + 1) return 1'b1;
    return 1'b0;
  endfunction

  // Called by the environment at every core clock edge.
  function void sample ();
    sample_load();
    if (enabled && vif.cb.core_rst_n && vif.cb.dtcm_axi_valid && vif.cb.dtcm_axi_ready) begin
      axi_grants++;
    end
    if (!vif.cb.core_rst_n || !vif.cb.dtcm_req_valid) begin
      current = 0;
      current_contended = 1'b0;
      return;
    end
    if (contended()) begin
      current_contended = 1'b1;
      if (enabled) contended_cycles++;
    end
    if (!vif.cb.dtcm_req_ready) begin
      if (vif.cb.dtcm_init_done) current++;
    end else begin
      if (enabled) begin
        accesses++;
        if (current > 0) waited_accesses++;
        if (current > 0 && !vif.cb.dtcm_req_we) waited_reads++;
        if (current_contended) contended_accesses++;
        if (current > max_wait) max_wait = current;
      end
      current = 0;
      current_contended = 1'b0;
    end
  endfunction
endclass
