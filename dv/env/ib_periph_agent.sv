// ib_periph_agent: model of the sequencer registers behind the 32-bit peripheral port.
//
// Every word of the first 4 KiB of the window reads back what was written (byte enables
// honoured), like the plain memory Spike puts there, except: the console at 0x4000_0000 prints
// the low byte of each write (a line at a time) and reads 0; the free-running counter at
// 0x4000_0200 reads the number of core cycles since reset. Read data is driven in the cycle
// after the request and replaced by a random value in the cycle after, so a DUT that samples it
// in the wrong cycle fails. Checked each cycle: no request during reset, no read and write
// together, a word-aligned address inside the window, a write with byte enables. Each read
// answered is queued (address, data) for the checker, which gives the data to the reference
// model as the expected value of the load that retires with that address.
class ib_periph_agent extends ib_agent_base;
  localparam bit [31:0] WindowBase = 32'h4000_0000;
  localparam bit [31:0] WindowBytes = 32'h0100_0000;
  localparam bit [31:0] ConsoleAddr = 32'h4000_0000;
  localparam bit [31:0] CounterAddr = 32'h4000_0200;

  virtual ib_periph_if vif;

  bit [31:0]       regs[bit [31:0]];
  longint unsigned counter;
  string           console_line;
  bit              data_driven;     // rdata holds read data in the current cycle
  int unsigned     reset_cycles;    // consecutive edges in reset
  longint unsigned reads;
  longint unsigned writes;
  ib_store_monitor store_mon;       // gets every write (set by ib_env)
  // Reads answered and not yet claimed by a retired load (take_read)
  bit [31:0]       read_addr_q[$];
  bit [31:0]       read_data_q[$];

  function new(string name, virtual ib_periph_if vif, ib_tb_cfg cfg);
    super.new(name, cfg);
    this.vif = vif;
    counter = 0;
    data_driven = 1'b1;
    reset_cycles = 0;
    console_line = "";
    reads = 0;
    writes = 0;
    store_mon = null;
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

  function void console_char(bit [7:0] c);
    if (c == 8'h0a) begin
      $display("console: %s", console_line);
      console_line = "";
    end else if (c != 8'h0d) begin
      console_line = {console_line, string'(c)};
    end
  endfunction

  function void flush_console();
    if (console_line.len() > 0) $display("console: %s", console_line);
    console_line = "";
  endfunction

  // The data of the oldest answered read of the word at addr; reads before it that no load
  // claimed (a load killed after its access) are dropped. Returns 0 if there is none.
  function bit take_read(bit [31:0] addr, output bit [31:0] data);
    int found;
    found = -1;
    foreach (read_addr_q[i]) begin
      if (found < 0 && read_addr_q[i] == {addr[31:2], 2'b00}) found = i;
    end
    data = '0;
    if (found < 0) return 1'b0;
    data = read_data_q[found];
    for (int i = 0; i <= found; i++) begin
      void'(read_addr_q.pop_front());
      void'(read_data_q.pop_front());
    end
    return 1'b1;
  endfunction

  task run();
    fork
      port_thread();
    join_none
  endtask

  task port_thread();
    forever begin
      bit        rd;
      bit        wr;
      bit [31:0] addr;
      @(vif.cb);
      rd = vif.cb.rd;
      wr = vif.cb.wr;
      addr = vif.cb.addr;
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
        vif.cb.rdata <= $urandom;
        continue;
      end
      reset_cycles = 0;
      counter++;
      if (rd && wr) error($sformatf("read and write in one cycle at 0x%08x", addr));
      if ((rd || wr) && addr[1:0] != 2'b00) error($sformatf("unaligned address 0x%08x", addr));
      if ((rd || wr) && (addr - WindowBase >= WindowBytes)) begin
        error($sformatf("address 0x%08x outside the peripheral window", addr));
      end
      if (wr && vif.cb.be == 4'b0000)
        error($sformatf("write without byte enables at 0x%08x", addr));
      if (rd) begin
        bit [31:0] value;
        reads++;
        value = read_word(addr);
        vif.cb.rdata <= value;
        read_addr_q.push_back(addr);
        read_data_q.push_back(value);
        data_driven = 1'b1;
      end else if (data_driven) begin
        vif.cb.rdata <= $urandom;
        data_driven = 1'b0;
      end
      if (wr) begin
        writes++;
        write_word(addr, vif.cb.be, vif.cb.wdata);
        if (store_mon != null) store_mon.observe_periph(addr, vif.cb.be, vif.cb.wdata);
      end
    end
  endtask
endclass
