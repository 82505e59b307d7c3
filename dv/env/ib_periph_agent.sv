// ib_periph_agent: model of the sequencer registers behind the 32-bit peripheral port.
//
// Every word of the first 4 KiB of the window reads back what was written (byte enables
// honoured), like the plain memory Spike puts there, except: the console at 0x4000_0000 prints
// the low byte of each write (a line at a time) and reads 0; the free-running counter at
// 0x4000_0200 reads the number of core cycles since reset; the four error words at
// 0x4000_0D00..0x4000_0D0F complete every access with err (the reference model is told that a
// load of them faults; a write to them changes nothing). Handshake: a request seen at a clock
// edge is answered after 0..cfg.periph_wait_max wait states (random; 0 by default, the
// single-cycle case): ready is low for that many cycles, during which the request must stay on
// the port unchanged, then high for one cycle with the read data and err; the request must be
// gone in that cycle. Read data is replaced by a random value in the cycle after, so a DUT that
// samples it in the wrong cycle fails. Checked each cycle: no request during reset, no read and
// write together, a word-aligned address inside the window, a write with byte enables, a held
// request, and one load-store error event (ERR_SRC_PERIPH_TIMEOUT, address, byte enables) in
// the cycle after each write answered with err, and none otherwise (unless lsu_events_checked
// is cleared: the fault tests check the fault collector's log instead). A test may give the
// words in [slow_base, slow_base + slow_bytes) a fixed number of wait states (slow_wait), to
// reach the peripheral timeout. Each read answered is
// queued (address, data, cycle) for the checker, which gives the data to the reference model as
// the expected value of the load that retires with that address; every write goes to the store
// monitor. A read is a sequencer access with effects, so each one answered without err must be
// claimed by exactly one retired load, in order: a read that a later load's claim passes over
// (a duplicate read, or a read of a load that never retired) and a read still unclaimed
// UnclaimedCycles cycles after its answer fail the test (a read while the core is halted is the
// debugger's system-bus access and is not queued). A load that the peripheral timeout unit
// completed with err retires as a load access fault while its read is still held at the pins
// (the unit keeps it there until the late answer): that read belongs to the faulted load and
// is not queued (orphan_read), or is taken from the queue if it was answered first. A reset of the port drops the reads
// not yet claimed (the loads they answered are reset too).
class ib_periph_agent extends ib_agent_base;
  localparam bit [31:0] WindowBase = 32'h4000_0000;
  localparam bit [31:0] WindowBytes = 32'h0100_0000;
  localparam bit [31:0] ConsoleAddr = 32'h4000_0000;
  localparam bit [31:0] CounterAddr = 32'h4000_0200;
  localparam bit [31:0] ErrBase = 32'h4000_0D00;
  localparam bit [31:0] ErrBytes = 32'h10;
  // A load retires a few cycles after its read is answered (the memory and writeback stages,
  // a held writeback); a read older than this has no load.
  localparam longint unsigned UnclaimedCycles = 256;

  virtual ib_periph_if vif;
  virtual ib_probe_if  probe;

  bit [31:0]       regs[bit [31:0]];
  bit              lsu_events_checked;
  bit [31:0]       slow_base;
  bit [31:0]       slow_bytes;
  int unsigned     slow_wait;
  bit              err_told[bit [31:0]];  // error words reported to the reference model
  longint unsigned counter;
  string           console_line;
  bit              data_driven;     // rdata holds read data in the current cycle
  int unsigned     reset_cycles;    // consecutive edges in reset
  longint unsigned reads;
  longint unsigned writes;
  longint unsigned wait_cycles;     // cycles with ready low
  longint unsigned err_answers;
  // The request being answered
  bit              busy;
  int unsigned     wait_left;
  bit              req_wr;
  bit [31:0]       req_addr;
  bit [3:0]        req_be;
  bit [31:0]       req_wdata;
  bit              done_last;       // ready was high with an answer in the cycle just ended
  bit              event_due;       // a write is answered with err in the next cycle
  bit [31:0]       event_addr;
  bit [3:0]        event_be;
  bit              check_due;       // its event is due in the cycle just ended
  bit [31:0]       check_addr;
  bit [3:0]        check_be;
  ib_store_monitor store_mon;       // gets every write (set by ib_env)
  // Reads answered and not yet claimed by a retired load (take_read)
  bit [31:0]       read_addr_q[$];
  bit [31:0]       read_data_q[$];
  longint unsigned read_cycle_q[$];  // value of counter when the read was answered
  bit              orphan_read;       // the read held at the pins belongs to a faulted load

  function new(string name, virtual ib_periph_if vif, virtual ib_probe_if probe, ib_tb_cfg cfg);
    super.new(name, cfg);
    this.vif = vif;
    this.probe = probe;
    counter = 0;
    data_driven = 1'b1;
    reset_cycles = 0;
    console_line = "";
    reads = 0;
    writes = 0;
    wait_cycles = 0;
    err_answers = 0;
    busy = 1'b0;
    orphan_read = 1'b0;
    done_last = 1'b0;
    event_due = 1'b0;
    check_due = 1'b0;
    store_mon = null;
    lsu_events_checked = 1'b1;
    slow_base = '0;
    slow_bytes = '0;
    slow_wait = 0;
  endfunction

  function bit is_err_word(bit [31:0] addr);
    return (addr - ErrBase) < ErrBytes;
  endfunction

  function bit [31:0] read_word(bit [31:0] addr);
    if (addr == ConsoleAddr) return '0;
    if (addr == CounterAddr) return counter[31:0];
    if (regs.exists(addr)) return regs[addr];
    return '0;
  endfunction

  function void write_word(bit [31:0] addr, bit [3:0] be, bit [31:0] wdata);
    bit [31:0] value;
    if (addr == ConsoleAddr) begin
      if (be[0]) console_char(wdata[7:0]);
      return;
    end
    if (addr == CounterAddr) return;
    value = regs.exists(addr) ? regs[addr] : '0;
    for (int unsigned b = 0; b < 4; b++) begin
      if (be[b]) value[8*b+:8] = wdata[8*b+:8];
    end
    regs[addr] = value;
  endfunction

  // The data of the oldest answered read of the word at addr, claimed by a retired load. Reads
  // before it that no load claimed (a duplicate read, or a load that did not retire after its
  // access) are errors and are dropped. Returns 0 if there is no read of the word.
  function bit take_read(bit [31:0] addr, output bit [31:0] data);
    int found;
    found = -1;
    foreach (read_addr_q[i]) begin
      if (found < 0 && read_addr_q[i] == {addr[31:2], 2'b00}) found = i;
    end
    data = '0;
    if (found < 0) return 1'b0;
    data = read_data_q[found];
    for (int i = 0; i < found; i++) begin
      error($sformatf(
            "read of 0x%08x (answered at port cycle %0d) claimed by no load: %s",
            read_addr_q[0],
            read_cycle_q[0],
            "a duplicate read or a read without a retired load"
            ));
      void'(read_addr_q.pop_front());
      void'(read_data_q.pop_front());
      void'(read_cycle_q.pop_front());
    end
    void'(read_addr_q.pop_front());
    void'(read_data_q.pop_front());
    void'(read_cycle_q.pop_front());
    return 1'b1;
  endfunction

  // A load access fault retired in the cycle just ended at a window address whose read is held
  // at the pins now: the peripheral timeout unit completed that load with err, and the read's
  // late answer belongs to it.
  function void note_faulted_loads();
    ib_if_pkg::ib_retire_t [1:0] r;
    r = probe.cb.retire;
    for (int unsigned s = 0; s < 2; s++) begin
      if (!r[s].valid || !r[s].trap || r[s].irq || r[s].cause != 32'd5) continue;
      if (r[s].tval - WindowBase >= WindowBytes || is_err_word({r[s].tval[31:2], 2'b00})) continue;
      if (busy && !req_wr && req_addr == {r[s].tval[31:2], 2'b00}) begin
        orphan_read = 1'b1;
        continue;
      end
      // The late answer came before the fault retired: the youngest read of the word is its.
      for (int i = read_addr_q.size() - 1; i >= 0; i--) begin
        if (read_addr_q[i] == {r[s].tval[31:2], 2'b00}) begin
          read_addr_q.delete(i);
          read_data_q.delete(i);
          read_cycle_q.delete(i);
          break;
        end
      end
    end
  endfunction

  // Each cycle: the oldest read not yet claimed is younger than UnclaimedCycles.
  function void check_unclaimed();
    if (read_cycle_q.size() == 0) return;
    if (counter - read_cycle_q[0] <= UnclaimedCycles) return;
    error($sformatf(
          "read of 0x%08x (answered at port cycle %0d) claimed by no load in %0d cycles",
          read_addr_q[0],
          read_cycle_q[0],
          UnclaimedCycles
          ));
    void'(read_addr_q.pop_front());
    void'(read_data_q.pop_front());
    void'(read_cycle_q.pop_front());
  endfunction

  function void console_char(bit [7:0] c);
    if (c == 8'h0a) begin
      $display("console: %s", console_line);
      console_line = "";
    end else if (c != 8'h0d) begin
      console_line = {console_line, string'(c)};
    end
  endfunction

  // End of the run: the rest of the console line, and the handshake figures of a run with wait
  // states or error answers.
  function void flush_console();
    if (console_line.len() > 0) $display("console: %s", console_line);
    console_line = "";
    if (cfg.periph_wait_max != 0 || err_answers != 0) begin
      $display("peripheral: %0d reads, %0d writes, %0d wait cycles, %0d error answers", reads,
               writes, wait_cycles, err_answers);
    end
  endfunction

  task run();
    fork
      port_thread();
    join_none
  endtask

  // Checks of a new request; draws its wait states.
  function void accept(bit rd, bit wr, bit [31:0] addr, bit [3:0] be, bit [31:0] wdata);
    if (rd && wr) error($sformatf("read and write in one cycle at 0x%08x", addr));
    if (addr[1:0] != 2'b00) error($sformatf("unaligned address 0x%08x", addr));
    if (addr - WindowBase >= WindowBytes) begin
      error($sformatf("address 0x%08x outside the peripheral window", addr));
    end
    if (wr && be == 4'b0000) error($sformatf("write without byte enables at 0x%08x", addr));
    // The reference model learns that a load of an error word faults before the load retires.
    if (is_err_word(addr) && !err_told.exists(addr)) begin
      ib_model_poison(addr, 1'b1);
      err_told[addr] = 1'b1;
    end
    req_wr = wr;
    req_addr = addr;
    req_be = be;
    req_wdata = wdata;
    wait_left = (cfg.periph_wait_max == 0) ? 0 : $urandom_range(cfg.periph_wait_max, 0);
    if (addr - slow_base < slow_bytes) wait_left = slow_wait;
  endfunction

  // Drives the answer of the request for the next cycle: ready with data and err.
  function void complete();
    bit err;
    err = is_err_word(req_addr);
    if (err) err_answers++;
    vif.cb.ready <= 1'b1;
    vif.cb.err <= err;
    if (req_wr) begin
      writes++;
      if (!err) write_word(req_addr, req_be, req_wdata);
      if (store_mon != null) store_mon.observe_periph(req_addr, req_be, req_wdata);
      if (data_driven) begin
        vif.cb.rdata <= $urandom;
        data_driven = 1'b0;
      end
      event_due = err;
      event_addr = req_addr;
      event_be = req_be;
    end else begin
      bit [31:0] value;
      reads++;
      value = err ? $urandom : read_word(req_addr);
      vif.cb.rdata <= value;
      // A read while the core is halted is the debugger's system-bus access, not a load's.
      if (!err && !probe.cb.dbg_halted && !orphan_read) begin
        read_addr_q.push_back(req_addr);
        read_data_q.push_back(value);
        read_cycle_q.push_back(counter);
      end
      data_driven = 1'b1;
    end
    busy = 1'b0;
    orphan_read = 1'b0;
    done_last = 1'b1;
  endfunction

  // The load-store unit's error event for a write answered with err comes one cycle after
  // the answer; no event comes otherwise.
  function void check_event(bit due, bit [31:0] addr, bit [3:0] be);
    ib_if_pkg::ib_err_event_t ev;
    ev = probe.cb.lsu_err_event;
    if (due) begin
      if (!ev.uncorrected || ev.corrected || ev.fatal ||
          ev.src != ib_if_pkg::ERR_SRC_PERIPH_TIMEOUT || ev.addr != addr || ev.be != be) begin
        error($sformatf(
              "no or a wrong error event for the write at 0x%08x (src %0d addr 0x%08x)",
              addr,
              ev.src,
              ev.addr
              ));
      end
    end else if (ev.corrected || ev.uncorrected || ev.fatal) begin
      error($sformatf("error event without an erroneous write (addr 0x%08x)", ev.addr));
    end
  endfunction

  task port_thread();
    forever begin
      bit        rd;
      bit        wr;
      bit [31:0] addr;
      bit        was_done;
      @(vif.cb);
      rd = vif.cb.rd;
      wr = vif.cb.wr;
      addr = vif.cb.addr;
      was_done = done_last;
      done_last = 1'b0;
      // The answer driven at the previous edge was in the cycle just ended; its error event
      // is in the cycle after.
      if (vif.cb.rst_ni && reset_cycles == 0 && lsu_events_checked) begin
        check_event(check_due, check_addr, check_be);
      end
      check_due = event_due;
      check_addr = event_addr;
      check_be = event_be;
      event_due = 1'b0;
      if (!vif.cb.rst_ni) begin
        // From the second edge in reset on: a reset that starts low takes effect at an edge.
        if (reset_cycles >= 2 && (rd || wr)) begin
          error($sformatf("request at 0x%08x during reset", addr));
        end
        reset_cycles++;
        counter = 0;
        regs.delete();
        read_addr_q.delete();
        read_data_q.delete();
        read_cycle_q.delete();
        busy = 1'b0;
        orphan_read = 1'b0;
        vif.cb.ready <= 1'b1;
        vif.cb.err <= 1'b0;
        vif.cb.rdata <= $urandom;
        continue;
      end
      reset_cycles = 0;
      counter++;
      note_faulted_loads();
      check_unclaimed();
      if (busy) begin
        // The request of a wait state stays on the port unchanged.
        wait_cycles++;
        if (!(rd || wr) || wr != req_wr || addr != req_addr ||
            (wr && (vif.cb.be != req_be || vif.cb.wdata != req_wdata))) begin
          error($sformatf("request at 0x%08x not held during its wait state", req_addr));
        end
        if (wait_left > 0) begin
          wait_left--;
          vif.cb.ready <= 1'b0;
        end else begin
          complete();
        end
        continue;
      end
      vif.cb.err <= 1'b0;
      if (was_done && (rd || wr)) begin
        error($sformatf("request at 0x%08x still on the port in its answer cycle", addr));
        continue;
      end
      if (rd || wr) begin
        accept(rd, wr, addr, vif.cb.be, vif.cb.wdata);
        if (wait_left == 0) begin
          complete();
        end else begin
          busy = 1'b1;
          wait_left--;
          vif.cb.ready <= 1'b0;
        end
      end else begin
        vif.cb.ready <= 1'b1;
        if (data_driven) begin
          vif.cb.rdata <= $urandom;
          data_driven = 1'b0;
        end
      end
    end
  endtask
endclass
