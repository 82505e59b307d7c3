// ib_order_monitor: the order of posted AXI stores against later accesses, measured at the
// pins (doc/dcache.rst, "Uncached and device paths"; doc/lsu.rst, fences). A store to Uncached
// memory or the Device region that retired is posted: it is owed an AW on the data master
// (taken in retirement order) and then a B. At every core clock edge:
//   - a peripheral-port request that began after such a store retired must not be presented
//     before the store's AW was accepted, nor while the B of any posted store is outstanding;
//   - after a fence with W or O in its predecessor set retires, no uncached or device AR or AW
//     of the data master and no peripheral request may be presented until every posted store
//     that retired before the fence has received its B.
// Each overtaking is counted with the cycles by which it came early (the worst is kept); the
// first one is the error message. A core reset clears the records (the stores it cut are not
// owed). sample() is called by the test every core clock edge.
class ib_order_monitor;
  localparam bit [31:0] UncachedBase = 32'hC000_0000;
  localparam bit [31:0] UncachedBytes = 32'h4000_0000;
  localparam bit [31:0] DeviceBase = 32'h6000_0000;
  localparam bit [31:0] DeviceBytes = 32'h2000_0000;
  localparam bit [6:0] OpMiscMem = 7'b0001111;

  virtual ib_probe_if  probe;
  virtual ib_axi_if    daxi;
  virtual ib_periph_if pp;
  longint unsigned     cycle;
  // Retired posted stores without an AW (retire cycle, address), and with an AW but no B
  longint unsigned     ret_cycle[$];
  bit [31:0]           ret_addr[$];
  longint unsigned     aw_seq[$];       // sequence number of each store with an AW, no B
  bit [3:0]            aw_id[$];
  longint unsigned     next_seq;        // of the next store to retire
  longint unsigned     b_seen_seq[$];   // sequence numbers whose B has arrived
  longint unsigned     fence_seq;       // stores with a sequence number below it must be done
  bit                  fence_open;
  longint unsigned     fence_cycle;
  bit                  pp_prev;
  bit [31:0]           pp_prev_addr;
  bit                  pp_prev_wr;
  longint unsigned     pp_start;
  // Results
  longint unsigned     posted_stores;
  longint unsigned     pp_checked;
  longint unsigned     fences_checked;
  int unsigned         violations;
  longint unsigned     worst_early;
  string               first_error;

  function new(virtual ib_probe_if probe, virtual ib_axi_if daxi, virtual ib_periph_if pp);
    this.probe = probe;
    this.daxi = daxi;
    this.pp = pp;
    cycle = 0;
    posted_stores = 0;
    pp_checked = 0;
    fences_checked = 0;
    violations = 0;
    worst_early = 0;
    first_error = "";
    clear();
  endfunction

  function void clear();
    ret_cycle.delete();
    ret_addr.delete();
    aw_seq.delete();
    aw_id.delete();
    b_seen_seq.delete();
    next_seq = 0;
    fence_seq = 0;
    fence_open = 1'b0;
    pp_prev = 1'b0;
  endfunction

  static function bit posted(bit [31:0] addr);
    return addr - UncachedBase < UncachedBytes || addr - DeviceBase < DeviceBytes;
  endfunction

  function void violation(string msg, longint unsigned early);
    violations++;
    if (early > worst_early) worst_early = early;
    if (first_error == "") begin
      first_error = $sformatf("cycle %0d: %s", cycle, msg);
      $display("[%0t] order monitor: ERROR %s", $time, first_error);
    end
  endfunction

  // The sequence number of the oldest posted store not yet answered, or next_seq.
  function longint unsigned oldest_open();
    longint unsigned oldest;
    oldest = next_seq - 64'(ret_cycle.size());
    foreach (aw_seq[i]) if (aw_seq[i] < oldest) oldest = aw_seq[i];
    return oldest;
  endfunction

  function void retire_step();
    ib_if_pkg::ib_retire_t [1:0] r;
    r = probe.cb.retire;
    for (int s = 0; s < 2; s++) begin
      if (!r[s].valid || r[s].trap || r[s].irq) continue;
      if (r[s].mem_valid && r[s].mem_we && posted(r[s].mem_addr)) begin
        ret_cycle.push_back(cycle);
        ret_addr.push_back(r[s].mem_addr);
        next_seq++;
        posted_stores++;
      end
      if (!r[s].rvc && r[s].raw[6:0] == OpMiscMem && r[s].raw[14:12] == 3'b000 &&
          (r[s].raw[24] || r[s].raw[26])) begin
        fence_seq = next_seq;
        fence_open = oldest_open() < fence_seq;
        fence_cycle = cycle;
        fences_checked++;
      end
    end
  endfunction

  // A request presented after a fence whose older posted stores are not all answered.
  function void fence_check(string what);
    if (!fence_open) return;
    if (oldest_open() >= fence_seq) begin
      fence_open = 1'b0;
      return;
    end
    violation($sformatf(
              "%s %0d cycles after a fence, before the B of an older posted store",
              what,
              cycle - fence_cycle
              ), 1);
  endfunction

  function void axi_step();
    if (daxi.mon_cb.awvalid && posted(daxi.mon_cb.awaddr)) fence_check("an uncached AW");
    if (daxi.mon_cb.arvalid && posted(daxi.mon_cb.araddr)) fence_check("an uncached AR");
    if (daxi.mon_cb.awvalid && daxi.mon_cb.awready && posted(daxi.mon_cb.awaddr)) begin
      if (ret_cycle.size() == 0) begin
        violation($sformatf(
                  "AW at 0x%08x with no retired uncached or device store", daxi.mon_cb.awaddr), 0);
      end else begin
        void'(ret_cycle.pop_front());
        void'(ret_addr.pop_front());
        aw_seq.push_back(next_seq - 64'(ret_cycle.size()) - 1);
        aw_id.push_back(daxi.mon_cb.awid);
      end
    end
    if (daxi.mon_cb.bvalid && daxi.mon_cb.bready) begin
      foreach (aw_id[i]) begin
        if (aw_id[i] == daxi.mon_cb.bid) begin
          aw_id.delete(i);
          aw_seq.delete(i);
          break;
        end
      end
    end
  endfunction

  function void pp_step();
    bit req;
    req = pp.cb.rd || pp.cb.wr;
    if (req && (!pp_prev || pp.cb.addr != pp_prev_addr || pp.cb.wr != pp_prev_wr)) begin
      pp_start = cycle;
    end
    pp_prev = req;
    pp_prev_addr = pp.cb.addr;
    pp_prev_wr = pp.cb.wr;
    if (!req) return;
    pp_checked++;
    fence_check("a peripheral request");
    if (ret_cycle.size() != 0 && ret_cycle[0] < pp_start) begin
      violation($sformatf(
                "peripheral %s at 0x%08x before the AW of the store to 0x%08x %s %0d",
                pp.cb.wr ? "write" : "read",
                pp.cb.addr,
                ret_addr[0],
                "that retired cycles earlier:",
                cycle - ret_cycle[0]
                ), cycle - ret_cycle[0]);
    end else if (aw_seq.size() != 0) begin
      violation($sformatf(
                "peripheral %s at 0x%08x while a posted store waits for its B",
                pp.cb.wr ? "write" : "read",
                pp.cb.addr
                ), 1);
    end
  endfunction

  function void sample ();
    cycle++;
    if (!probe.cb.core_rst_n) begin
      clear();
      return;
    end
    axi_step();
    pp_step();
    retire_step();
  endfunction
endclass
