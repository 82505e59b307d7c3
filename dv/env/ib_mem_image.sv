// ib_mem_image: the memory behind the DUT's AXI masters (Memory at 0x8000_0000 and Uncached
// memory at 0xC000_0000, doc/architecture.rst). One sparse byte image serves the instruction
// and the data master's agents; the environment fills it from the program's segments in those
// regions, and at the end of a test it is compared with the reference model's memory. Bytes
// never written read as zero, as in the model.
class ib_mem_image;
  localparam bit [31:0] MemBase = 32'h8000_0000;
  localparam bit [31:0] MemBytes = 32'h4000_0000;
  localparam bit [31:0] UncachedBase = 32'hC000_0000;
  localparam bit [31:0] UncachedBytes = 32'h4000_0000;

  bit [7:0] mem[bit [31:0]];

  function bit in_mem(bit [31:0] addr);
    return addr - MemBase < MemBytes;
  endfunction

  function bit in_uncached(bit [31:0] addr);
    return addr - UncachedBase < UncachedBytes;
  endfunction

  // Whether the image backs addr (Memory or Uncached memory).
  function bit backs(bit [31:0] addr);
    return in_mem(addr) || in_uncached(addr);
  endfunction

  function bit [7:0] read_byte(bit [31:0] addr);
    return mem.exists(addr) ? mem[addr] : 8'h00;
  endfunction

  function void write_byte(bit [31:0] addr, bit [7:0] value);
    mem[addr] = value;
  endfunction

  function bit [31:0] read_word(bit [31:0] addr);
    bit [31:0] v;
    for (int unsigned b = 0; b < 4; b++) v[8*b+:8] = read_byte(addr + b);
    return v;
  endfunction

  // Word addresses of every word the image holds a byte of, in ascending order.
  function void words(ref bit [31:0] list[$]);
    bit [31:0] last;
    bit        have_last;
    list.delete();
    have_last = 1'b0;
    foreach (mem[addr]) begin
      if (!have_last || {addr[31:2], 2'b00} != last) begin
        last = {addr[31:2], 2'b00};
        have_last = 1'b1;
        list.push_back(last);
      end
    end
  endfunction
endclass
