// ib_axi_mem_agent: AXI4 memory model behind one of the DUT's masters (instruction or data).
//
// Memory and Uncached memory are the shared image (ib_mem_image) of both masters' agents; the
// Device region is this agent's own register space, which reads back what was written. The
// agent lives on the interface's reset (the power-on reset), never on the core's: a core
// reset alone leaves its accepted bursts in flight, and each is answered. Addresses are
// accepted with random ready; each burst gets a random latency; among the bursts due, one is
// picked at random, so responses of different IDs are reordered while one ID stays in order. A
// write lands in memory when its B response is given (never at its W beats), so two writes of
// one line under two IDs land in either order and a stale copy that lands last is left in
// memory. INCR, WRAP and FIXED bursts are served at the AXI4 specification's beat addresses.
// Errors: error_pct bursts answer SLVERR, a decerr window DECERR; inject() adds, for the next
// count bursts that touch a window (reads only, writes only or both): SLVERR, DECERR, no
// response (the burst and every later one of its ID wait until release_dropped), a fixed
// latency, an address channel that stops accepting once a request of the window is presented
// (InjStallAddr), or a W channel that stops accepting at the first beat of a burst of the window
// (InjStallW), each until release_stalls. inject_kind() does the same for the next bursts of
// one transaction kind (kind_of: refill, prefetch, uncached or device load, write-back,
// uncached or device store). Plusarg windows (read_window_plusargs): +<port>_rd_slverr_base=
// <hex> +<port>_rd_slverr_bytes=<n>, likewise _rd_decerr_, _wr_slverr_, _wr_decerr_ (<port>
// daxi or iaxi), which also mark the burst's words as error words in the reference model. A
// burst that answers an error writes nothing; a write whose response is dropped writes its data.
// A request into the forbid window, or any request while traffic_allowed is clear, is an
// error. ib_axi_checker checks the DUT's side of the port every cycle.
class ib_axi_mem_agent extends ib_agent_base;
  virtual ib_axi_if vif;
  int unsigned      data_bytes;

  // Knobs
  bit          traffic_allowed;
  bit          read_only;
  int unsigned ready_pct;
  int unsigned min_latency;
  int unsigned max_latency;
  int unsigned error_pct;
  bit [31:0]   decerr_base;
  bit [31:0]   decerr_bytes;
  bit [31:0]   forbid_base;   // a request into [forbid_base, + forbid_bytes) is an error: no
  bit [31:0]   forbid_bytes;  // access of the program may reach the bus there (wrong path)

  // Error injection (inject()): windows, each for its next count bursts (0: every burst)
  localparam int unsigned InjSlvErr = 0;
  localparam int unsigned InjDecErr = 1;
  localparam int unsigned InjNoResponse = 2;
  localparam int unsigned InjLate = 3;
  localparam int unsigned InjStallAddr = 4;
  localparam int unsigned InjStallW = 5;
  localparam int unsigned DirBoth = 0;
  localparam int unsigned DirRead = 1;
  localparam int unsigned DirWrite = 2;
  bit [31:0]   inj_base[$];
  bit [31:0]   inj_bytes[$];
  int unsigned inj_kind[$];
  int unsigned inj_count[$];
  int unsigned inj_latency[$];
  int unsigned inj_dir[$];
  bit          inj_mark[$];     // mark the burst's words in the reference model
  longint unsigned injected;
  longint unsigned last_inj_cycle;  // cycle of the address handshake of that burst
  bit [3:0]    last_inj_id;     // ID and address of the last burst that took an injection
  bit [31:0]   last_inj_addr;

  // Transaction kinds (kind_of), told apart by master, direction, region and burst type
  localparam int unsigned KindRefill = 0;
  localparam int unsigned KindPrefetch = 1;
  localparam int unsigned KindUncachedLoad = 2;
  localparam int unsigned KindDeviceLoad = 3;
  localparam int unsigned KindWriteBack = 4;
  localparam int unsigned KindUncachedStore = 5;
  localparam int unsigned KindDeviceStore = 6;
  localparam int unsigned KindOther = 7;
  localparam int unsigned Kinds = 8;
  localparam bit [31:0] DeviceBase = 32'h6000_0000;
  localparam bit [31:0] DeviceBytes = 32'h2000_0000;
  int unsigned kind_inj_kind[Kinds];
  int unsigned kind_inj_count[Kinds];  // bursts of the kind still to take it
  longint unsigned bursts_of_kind[Kinds];
  longint unsigned injected_of_kind[Kinds];
  ib_axi_txn   dropped[$];       // bursts whose response was dropped, in acceptance order
  ib_axi_txn   injected_txns[$]; // every burst that took an injection (window or kind)
  ib_axi_txn   accepted_writes[$];  // every write burst accepted (record_writes set)
  bit          record_writes;

  // Stalls: a channel that stopped accepting (until release_stalls)
  bit          ar_stalled;
  bit          aw_stalled;
  ib_axi_txn   w_stall_txn;      // the write whose data the W channel no longer accepts
  longint unsigned stall_cycle;  // cycle at which the last stall began
  int unsigned stalls;

  ib_mem_image   image;
  bit [7:0]      dev_mem[bit [31:0]];  // Device region registers
  ib_axi_checker chk;
  int unsigned   chk_reported;

  // Accepted bursts waiting to be answered
  ib_axi_txn       rd_pending[$];
  longint unsigned rd_due[$];
  ib_axi_txn       wr_addr_q[$];     // write addresses waiting for their data
  ib_axi_txn       wr_pending[$];    // writes with all data, waiting for their response
  longint unsigned wr_due[$];

  longint unsigned cycle;
  longint unsigned requests;

  // Channel state of the cycle being driven
  bit          ar_ready_now;
  ib_axi_txn   r_cur;
  int unsigned r_beat;
  bit          r_valid_now;
  bit          aw_ready_now;
  bit          w_ready_now;
  ib_axi_txn   b_cur;
  bit          b_valid_now;

  function new(string name, virtual ib_axi_if vif, ib_tb_cfg cfg, bit read_only,
               ib_mem_image image);
    super.new(name, cfg);
    this.vif = vif;
    this.read_only = read_only;
    this.image = image;
    chk = new(name, cfg.axi_data_bytes, cfg.axi_max_reads, read_only);
    chk_reported = 0;
    injected = 0;
    last_inj_id = '0;
    last_inj_addr = '0;
    last_inj_cycle = 0;
    data_bytes = cfg.axi_data_bytes;
    for (int k = 0; k < Kinds; k++) begin
      kind_inj_kind[k] = InjSlvErr;
      kind_inj_count[k] = 0;
      bursts_of_kind[k] = 0;
      injected_of_kind[k] = 0;
    end
    record_writes = 1'b0;
    ar_stalled = 1'b0;
    aw_stalled = 1'b0;
    w_stall_txn = null;
    stall_cycle = 0;
    stalls = 0;
    traffic_allowed = 1'b0;
    ready_pct = 70;
    min_latency = 1;
    max_latency = 20;
    error_pct = 0;
    decerr_base = '0;
    decerr_bytes = '0;
    forbid_base = '0;
    forbid_bytes = '0;
    cycle = 0;
    requests = 0;
    ar_ready_now = 1'b0;
    r_cur = null;
    r_beat = 0;
    r_valid_now = 1'b0;
    aw_ready_now = 1'b0;
    w_ready_now = 1'b0;
    b_cur = null;
    b_valid_now = 1'b0;
    read_window_plusargs(read_only ? "iaxi" : "daxi");
  endfunction

  // Direction windows of a run (header): every burst of that direction, no count.
  function void read_window_plusargs(string port);
    string dirs[2] = '{"rd", "wr"};
    string kinds[2] = '{"slverr", "decerr"};
    foreach (dirs[d]) begin
      foreach (kinds[k]) begin
        bit [31:0] base;
        int unsigned bytes;
        string prefix;
        prefix = {port, "_", dirs[d], "_", kinds[k]};
        if ($value$plusargs(
            {prefix, "_base=%h"}, base
          ) && $value$plusargs(
            {prefix, "_bytes=%d"}, bytes
          )) begin
          inject(base, bytes, k == 0 ? InjSlvErr : InjDecErr, 0, 0, d == 0 ? DirRead : DirWrite,
                 1'b1);
        end
      end
    end
  endfunction

  // Ready of the next cycle: random under back-pressure; always high while no traffic is
  // expected, so that an idle port costs no drive.
  function bit ready_draw();
    return !traffic_allowed || !cfg.backpressure || ($urandom_range(99) < ready_pct);
  endfunction

  function int unsigned latency_draw();
    return $urandom_range(max_latency, min_latency);
  endfunction

  // A test's error injection: the next count bursts (0: every burst until clear_injections)
  // with a beat in [base, base + bytes) answer SLVERR or DECERR (InjSlvErr, InjDecErr), never
  // answer (InjNoResponse), or answer after exactly latency cycles (InjLate; a latency other
  // than 0 also fixes the latency of an error burst); dir limits the
  // window to reads or writes, mark marks the words of each burst it answers in the model.
  function void inject(bit [31:0] base, bit [31:0] bytes, int unsigned kind, int unsigned count,
                       int unsigned latency = 0, int unsigned dir = DirBoth, bit mark = 1'b0);
    inj_base.push_back(base);
    inj_bytes.push_back(bytes);
    inj_kind.push_back(kind);
    inj_count.push_back(count);
    inj_latency.push_back(latency);
    inj_dir.push_back(dir);
    inj_mark.push_back(mark);
  endfunction

  function void remove_injection(int i);
    inj_base.delete(i);
    inj_bytes.delete(i);
    inj_kind.delete(i);
    inj_count.delete(i);
    inj_latency.delete(i);
    inj_dir.delete(i);
    inj_mark.delete(i);
  endfunction

  function void clear_injections();
    while (inj_base.size() > 0) remove_injection(0);
  endfunction

  // Removes every window that starts at base.
  function void remove_injections_at(bit [31:0] base);
    for (int i = inj_base.size() - 1; i >= 0; i--) begin
      if (inj_base[i] == base) remove_injection(i);
    end
  endfunction

  // The first injection window the burst touches, or -1; its count is used up by the burst.
  function int injection_of(ib_axi_txn t);
    foreach (inj_base[i]) begin
      if (inj_dir[i] == (t.write ? DirRead : DirWrite)) continue;
      if (inj_kind[i] == InjStallAddr) continue;
      for (int unsigned n = 0; n < t.beats(); n++) begin
        if (t.beat_addr(n) - inj_base[i] < inj_bytes[i]) begin
          int k;
          k = i;
          return k;
        end
      end
    end
    return -1;
  endfunction

  // The transaction kind of a burst: on the instruction master a WRAP read is a demand refill
  // and an INCR read a prefetch (doc/icache.rst); on the data master the region of the address
  // gives it (doc/dcache.rst, AXI4 data master).
  function int unsigned kind_of(ib_axi_txn t);
    if (read_only) return t.burst == ib_axi_txn::BurstWrap ? KindRefill : KindPrefetch;
    if (image.in_mem(t.addr)) return t.write ? KindWriteBack : KindRefill;
    if (image.in_uncached(t.addr)) return t.write ? KindUncachedStore : KindUncachedLoad;
    if (t.addr - DeviceBase < DeviceBytes) return t.write ? KindDeviceStore : KindDeviceLoad;
    return KindOther;
  endfunction

  static function string kind_name(int unsigned k);
    case (k)
      KindRefill: return "refill";
      KindPrefetch: return "prefetch";
      KindUncachedLoad: return "uncached load";
      KindDeviceLoad: return "device load";
      KindWriteBack: return "write-back";
      KindUncachedStore: return "uncached store";
      KindDeviceStore: return "device store";
      default: return "other";
    endcase
  endfunction

  // A test's injection by transaction kind: the next count bursts of kind k take inj (InjSlvErr,
  // InjDecErr, InjNoResponse or InjStallW).
  function void inject_kind(int unsigned k, int unsigned inj, int unsigned count);
    kind_inj_kind[k] = inj;
    kind_inj_count[k] = count;
  endfunction

  // Whether an address-channel request at addr opens a stall window (InjStallAddr); the window
  // is used up.
  function bit stall_hit(bit write, bit [31:0] addr);
    foreach (inj_base[i]) begin
      if (inj_kind[i] != InjStallAddr) continue;
      if (inj_dir[i] == (write ? DirRead : DirWrite)) continue;
      if (addr - inj_base[i] < inj_bytes[i]) begin
        if (inj_count[i] == 1) remove_injection(i);
        else if (inj_count[i] > 1) inj_count[i]--;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function bit stall_armed(bit write);
    foreach (inj_base[i]) begin
      if (inj_kind[i] == InjStallAddr && inj_dir[i] != (write ? DirRead : DirWrite)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Every stalled channel accepts again (the downstream reset that precedes the isolation's
  // release): the held address is taken, the W channel takes the stalled burst's data.
  function void release_stalls();
    ar_stalled = 1'b0;
    aw_stalled = 1'b0;
    w_stall_txn = null;
  endfunction

  // Every burst whose response was dropped is answered after its latency (a late response).
  function void release_dropped();
    foreach (rd_pending[i]) begin
      if (rd_pending[i].no_response) begin
        rd_pending[i].no_response = 1'b0;
        rd_due[i] = due_of(rd_pending[i]);
      end
    end
    foreach (wr_pending[i]) begin
      if (wr_pending[i].no_response) begin
        wr_pending[i].no_response = 1'b0;
        wr_due[i] = due_of(wr_pending[i]);
      end
    end
  endfunction

  // Marks every word of the beat at addr as an error word in the reference model (a build
  // without the model, such as the agent's own bench, has nothing to mark).
  function void mark_beat(bit [31:0] addr);
`ifdef IB_MODEL_DPI_SVH
    bit [31:0] beat_base;
    beat_base = addr & ~(data_bytes - 1);
    for (int unsigned b = 0; b < data_bytes; b += 4) ib_model_poison(beat_base + b, 1'b1);
`endif
  endfunction

  // Applies injection inj to burst t (no response, a W stall or an error code).
  function void apply_injection(ib_axi_txn t, int unsigned inj);
    injected++;
    last_inj_id = t.id;
    last_inj_addr = t.addr;
    last_inj_cycle = cycle;
    injected_txns.push_back(t);
    case (inj)
      InjSlvErr: t.expected_resp = ib_axi_txn::RespSlvErr;
      InjDecErr: t.expected_resp = ib_axi_txn::RespDecErr;
      InjNoResponse: begin
        t.no_response = 1'b1;
        dropped.push_back(t);
      end
      InjStallW: begin
        if (t.write) begin
          w_stall_txn = t;
          stall_cycle = cycle;
          stalls++;
        end
      end
      default: ;
    endcase
  endfunction

  function bit [1:0] resp_of(ib_axi_txn t);
    int i;
    int unsigned k;
    k = kind_of(t);
    bursts_of_kind[k]++;
    if (kind_inj_count[k] != 0) begin
      kind_inj_count[k]--;
      injected_of_kind[k]++;
      apply_injection(t, kind_inj_kind[k]);
      if (t.expected_resp != ib_axi_txn::RespOkay) return t.expected_resp;
      if (t.no_response) return ib_axi_txn::RespOkay;
    end
    i = injection_of(t);
    if (i >= 0) begin
      if (inj_mark[i]) begin
        for (int unsigned n = 0; n < t.beats(); n++) mark_beat(t.beat_addr(n));
      end
      if (inj_latency[i] != 0) t.fixed_latency = inj_latency[i];
      apply_injection(t, inj_kind[i]);
      if (inj_count[i] == 1) begin
        remove_injection(i);
      end else if (inj_count[i] > 1) begin
        inj_count[i]--;
      end
      if (t.expected_resp != ib_axi_txn::RespOkay) return t.expected_resp;
    end
    for (int unsigned n = 0; n < t.beats(); n++) begin
      if (t.beat_addr(n) - decerr_base < decerr_bytes) return ib_axi_txn::RespDecErr;
    end
    if ($urandom_range(99) < error_pct) return ib_axi_txn::RespSlvErr;
    return ib_axi_txn::RespOkay;
  endfunction

  // Cycle at which the burst may be answered.
  function longint unsigned due_of(ib_axi_txn t);
    if (t.fixed_latency != 0) return cycle + 64'(t.fixed_latency);
    return cycle + 64'(latency_draw());
  endfunction

  function bit [7:0] mem_read(bit [31:0] addr);
    if (image.backs(addr)) return image.read_byte(addr);
    return dev_mem.exists(addr) ? dev_mem[addr] : 8'h00;
  endfunction

  function void mem_write(bit [31:0] addr, bit [7:0] value);
    if (image.backs(addr)) image.write_byte(addr, value);
    else dev_mem[addr] = value;
  endfunction

  // The burst of an address handshake (AR or AW) of this cycle, with the response it gets.
  function ib_axi_txn accept_addr(bit write, bit [3:0] id, bit [31:0] addr, bit [7:0] len,
                                  bit [2:0] size, bit [1:0] burst);
    ib_axi_txn t;
    t = new(data_bytes);
    t.write = write;
    t.id = id;
    t.addr = addr;
    t.len = len;
    t.size = size;
    t.burst = burst;
    t.expected_resp = resp_of(t);
    requests++;
    return t;
  endfunction

  function bit [63:0] read_beat(ib_axi_txn t, int unsigned n);
    bit [31:0] beat_base;
    bit [63:0] value;
    beat_base = t.beat_addr(n) & ~(data_bytes - 1);
    value = '0;
    for (int unsigned b = 0; b < data_bytes; b++) value[8*b+:8] = mem_read(beat_base + b);
    return value;
  endfunction

  function void write_beat(ib_axi_txn t, int unsigned n);
    bit [31:0] beat_base;
    beat_base = t.beat_addr(n) & ~(data_bytes - 1);
    for (int unsigned b = 0; b < data_bytes; b++) begin
      if (t.strb[n][b]) mem_write(beat_base + b, t.data[n][8*b+:8]);
    end
  endfunction

  // Index of a random burst whose latency has passed and that is the oldest of its ID.
  function int pick(ref ib_axi_txn q[$], ref longint unsigned due[$]);
    int candidates[$];
    foreach (q[i]) begin
      bit older_same_id;
      older_same_id = 1'b0;
      for (int j = 0; j < i; j++) begin
        if (q[j].id == q[i].id) older_same_id = 1'b1;
      end
      if (!older_same_id && due[i] <= cycle && !q[i].no_response) candidates.push_back(i);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1, 0)];
  endfunction

  task run();
    fork
      channel_thread();
    join_none
  endtask

  // One thread for every channel: handshakes of the cycle that ended, then the next cycle's
  // values (driven only when they change).
  task channel_thread();
    forever begin
      @(vif.mon_cb);
      cycle++;
      chk.sample(vif);
      if (chk.errors != 0 && chk_reported == 0) begin
        error(chk.first_error);
        chk_reported = 1;
      end
      if (!vif.mon_cb.rst_ni) begin
        idle_channels();
        continue;
      end
      step_ar();
      step_r();
      if (!read_only) begin
        step_aw();
        step_w();
        step_b();
      end
    end
  endtask

  // During reset: every ready and valid low, every accepted burst dropped.
  function void idle_channels();
    vif.arready <= 1'b0;
    vif.rvalid <= 1'b0;
    if (!read_only) begin
      vif.awready <= 1'b0;
      vif.wready <= 1'b0;
      vif.bvalid <= 1'b0;
    end
    ar_ready_now = 1'b0;
    r_cur = null;
    r_beat = 0;
    r_valid_now = 1'b0;
    aw_ready_now = 1'b0;
    w_ready_now = 1'b0;
    b_cur = null;
    b_valid_now = 1'b0;
    ar_stalled = 1'b0;
    aw_stalled = 1'b0;
    w_stall_txn = null;
    rd_pending.delete();
    rd_due.delete();
    wr_addr_q.delete();
    wr_pending.delete();
    wr_due.delete();
  endfunction

  // Ready of an address channel for the next cycle. While a stall window is armed on it, ready
  // rises only for the request held at this edge without a handshake (its payload stays until
  // ready), and a request inside the window stalls the channel for good instead.
  function bit addr_ready_next(bit write, bit valid, bit [31:0] addr, bit ready_now,
                               ref bit stalled);
    if (stalled) return 1'b0;
    if (!stall_armed(write)) return ready_draw();
    if (!valid || ready_now) return 1'b0;
    if (stall_hit(write, addr)) begin
      stalled = 1'b1;
      stall_cycle = cycle;
      stalls++;
      return 1'b0;
    end
    return ready_draw();
  endfunction

  function void step_ar();
    bit ready_next;
    if (vif.mon_cb.arvalid && !traffic_allowed) begin
      error($sformatf("unexpected read request at 0x%08x", vif.mon_cb.araddr));
    end
    if (vif.mon_cb.arvalid && vif.mon_cb.araddr - forbid_base < forbid_bytes) begin
      error($sformatf("read request at 0x%08x, which no access may reach", vif.mon_cb.araddr));
    end
    if (ar_ready_now && vif.mon_cb.arvalid) begin
      ib_axi_txn t;
      t = accept_addr(
        1'b0,
        vif.mon_cb.arid,
        vif.mon_cb.araddr,
        vif.mon_cb.arlen,
        vif.mon_cb.arsize,
        vif.mon_cb.arburst
      );
      rd_pending.push_back(t);
      rd_due.push_back(due_of(t));
    end
    ready_next =
      addr_ready_next(1'b0, vif.mon_cb.arvalid, vif.mon_cb.araddr, ar_ready_now, ar_stalled);
    if (ready_next != ar_ready_now) vif.arready <= ready_next;
    ar_ready_now = ready_next;
  endfunction

  function void step_r();
    bit fired;
    fired = r_valid_now && vif.mon_cb.rready;
    if (fired) begin
      r_valid_now = 1'b0;
      r_beat++;
      if (r_beat == r_cur.beats()) r_cur = null;
    end
    if (r_cur == null) begin
      int idx;
      idx = pick(rd_pending, rd_due);
      if (idx >= 0) begin
        r_cur = rd_pending[idx];
        rd_pending.delete(idx);
        rd_due.delete(idx);
        r_beat = 0;
      end
    end
    if (r_valid_now) return;
    if (r_cur != null && ready_draw()) begin
      vif.rid <= r_cur.id;
      vif.rdata <= (r_cur.expected_resp == ib_axi_txn::RespOkay) ?
          read_beat(r_cur, r_beat) : 64'({$urandom, $urandom});
      vif.rresp <= r_cur.expected_resp;
      vif.rlast <= (r_beat == r_cur.beats() - 1);
      vif.rvalid <= 1'b1;
      r_valid_now = 1'b1;
    end else if (fired) begin
      vif.rvalid <= 1'b0;
    end
  endfunction

  function void step_aw();
    bit ready_next;
    if (vif.mon_cb.awvalid && !traffic_allowed) begin
      error($sformatf("unexpected write request at 0x%08x", vif.mon_cb.awaddr));
    end
    if (vif.mon_cb.awvalid && vif.mon_cb.awaddr - forbid_base < forbid_bytes) begin
      error($sformatf("write request at 0x%08x, which no access may reach", vif.mon_cb.awaddr));
    end
    if (aw_ready_now && vif.mon_cb.awvalid) begin
      ib_axi_txn t;
      t = accept_addr(
        1'b1,
        vif.mon_cb.awid,
        vif.mon_cb.awaddr,
        vif.mon_cb.awlen,
        vif.mon_cb.awsize,
        vif.mon_cb.awburst
      );
      wr_addr_q.push_back(t);
      if (record_writes) accepted_writes.push_back(t);
    end
    ready_next =
      addr_ready_next(1'b1, vif.mon_cb.awvalid, vif.mon_cb.awaddr, aw_ready_now, aw_stalled);
    if (ready_next != aw_ready_now) vif.awready <= ready_next;
    aw_ready_now = ready_next;
  endfunction

  // Write data in address order; a beat that arrives before its address waits (ready low). The
  // data lands at the B response (step_b), or here for a write whose response is dropped.
  function void step_w();
    bit ready_next;
    if (vif.mon_cb.wvalid && !traffic_allowed) error("unexpected write data");
    if (w_ready_now && vif.mon_cb.wvalid) begin
      ib_axi_txn t;
      int unsigned n;
      t = wr_addr_q[0];
      n = t.data.size();
      t.data.push_back(vif.mon_cb.wdata);
      t.strb.push_back(vif.mon_cb.wstrb);
      if (vif.mon_cb.wlast != (n == t.beats() - 1)) begin
        error($sformatf(
              "%s: WLAST %0d on beat %0d of %0d", t.sprint(), vif.mon_cb.wlast, n, t.beats()));
      end
      if ((vif.mon_cb.wstrb & ~t.beat_lanes(n)) != 0) begin
        error(
          $sformatf(
          "%s: WSTRB 0x%02x outside the active lanes on beat %0d", t.sprint(), vif.mon_cb.wstrb, n
          ));
      end
      if (t.expected_resp == ib_axi_txn::RespOkay && t.no_response) write_beat(t, n);
      if (n == t.beats() - 1) begin
        void'(wr_addr_q.pop_front());
        wr_pending.push_back(t);
        wr_due.push_back(due_of(t));
      end
    end
    ready_next = (wr_addr_q.size() > 0) && wr_addr_q[0] != w_stall_txn && ready_draw();
    if (ready_next != w_ready_now) vif.wready <= ready_next;
    w_ready_now = ready_next;
  endfunction

  function void step_b();
    bit fired;
    fired = b_valid_now && vif.mon_cb.bready;
    if (fired) begin
      b_valid_now = 1'b0;
      b_cur = null;
    end
    if (b_cur == null) begin
      int idx;
      idx = pick(wr_pending, wr_due);
      if (idx >= 0) begin
        b_cur = wr_pending[idx];
        wr_pending.delete(idx);
        wr_due.delete(idx);
        if (b_cur.expected_resp == ib_axi_txn::RespOkay) begin
          for (int unsigned n = 0; n < b_cur.beats(); n++) write_beat(b_cur, n);
        end
        b_cur.done_cycle = cycle;
      end
    end
    if (b_valid_now) return;
    if (b_cur != null && ready_draw()) begin
      vif.bid <= b_cur.id;
      vif.bresp <= b_cur.expected_resp;
      vif.bvalid <= 1'b1;
      b_valid_now = 1'b1;
    end else if (fired) begin
      vif.bvalid <= 1'b0;
    end
  endfunction
endclass
