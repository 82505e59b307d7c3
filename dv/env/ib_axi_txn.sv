// ib_axi_txn: one AXI4 burst, read or write, with its beats, strobes and responses.
//
// Beat addresses and active byte lanes follow the AXI4 specification's burst address
// formulas for FIXED, INCR (unaligned first beat allowed) and WRAP bursts. random_burst() draws
// a legal burst inside an address window with $urandom (Verilator's randomize() is too slow
// for continuous traffic); data and strobes are drawn per beat.
class ib_axi_txn;
  localparam bit [1:0] BurstFixed = 2'b00;
  localparam bit [1:0] BurstIncr = 2'b01;
  localparam bit [1:0] BurstWrap = 2'b10;
  localparam bit [1:0] RespOkay = 2'b00;
  localparam bit [1:0] RespSlvErr = 2'b10;
  localparam bit [1:0] RespDecErr = 2'b11;

  bit              write;
  bit [3:0]        id;
  bit [31:0]       addr;
  bit [7:0]        len;
  bit [2:0]        size;
  bit [1:0]        burst;
  bit [63:0]       data[$];          // write data, or read data as returned
  bit [7:0]        strb[$];          // write strobes
  bit [1:0]        resp[$];          // read: one per beat; write: one
  bit [1:0]        expected_resp;
  bit              check_data;       // read: compare the active lanes with expected[]
  bit [63:0]       expected[$];
  bit              notify_model;     // write: tell the reference model when it completes
  bit              no_response;      // memory agent: never answer this burst (injected)
  int unsigned     fixed_latency;    // memory agent: answer after this many cycles (0: random)
  bit              done;
  longint unsigned issue_cycle;
  realtime         queue_time;       // when the burst was queued (time base across classes)
  bit              check_model;      // read: compare the data with the reference model
  longint unsigned done_cycle;
  int unsigned     data_bytes;       // width of the port

  function new(int unsigned data_bytes);
    this.data_bytes = data_bytes;
    write = 1'b0;
    id = '0;
    addr = '0;
    len = '0;
    size = 3'($clog2(data_bytes));
    burst = BurstIncr;
    expected_resp = RespOkay;
    check_data = 1'b0;
    notify_model = 1'b0;
    no_response = 1'b0;
    fixed_latency = 0;
    done = 1'b0;
    issue_cycle = 0;
    queue_time = 0;
    check_model = 1'b0;
    done_cycle = 0;
  endfunction

  function int unsigned beats();
    return int'(len) + 1;
  endfunction

  function int unsigned number_bytes();
    return 1 << size;
  endfunction

  function bit [31:0] beat_addr(int unsigned n);
    bit [31:0] nb;
    bit [31:0] aligned;
    bit [31:0] total;
    bit [31:0] boundary;
    bit [31:0] a;
    nb = number_bytes();
    aligned = addr & ~(nb - 1);
    case (burst)
      BurstFixed: return addr;
      BurstWrap: begin
        total = nb * beats();
        boundary = addr & ~(total - 1);
        a = aligned + n * nb;
        if (a >= boundary + total) a = a - total;
        return a;
      end
      default: return (n == 0) ? addr : aligned + n * nb;
    endcase
  endfunction

  // Active byte lanes of beat n.
  function bit [7:0] beat_lanes(int unsigned n);
    bit [31:0] a;
    bit [31:0] nb;
    int unsigned lower;
    int unsigned upper;
    bit [7:0] lanes;
    a = beat_addr(n);
    nb = number_bytes();
    lower = a & (data_bytes - 1);
    upper = ((a & ~(nb - 1)) & (data_bytes - 1)) + nb - 1;
    lanes = '0;
    for (int unsigned lane = 0; lane < 8; lane++) begin
      if (lane >= lower && lane <= upper) lanes[lane] = 1'b1;
    end
    return lanes;
  endfunction

  // Fills write data and strobes: active lanes only; partial_pct of the beats get a random
  // subset of their lanes.
  function void fill_write(int unsigned partial_pct);
    data.delete();
    strb.delete();
    for (int unsigned n = 0; n < beats(); n++) begin
      bit [7:0] lanes;
      lanes = beat_lanes(n);
      data.push_back({$urandom, $urandom});
      if ($urandom_range(99) < partial_pct) strb.push_back(lanes & 8'($urandom));
      else strb.push_back(lanes);
    end
  endfunction

  // A legal burst inside [base, base + bytes): base and bytes are multiples of 128.
  function void random_burst(bit write, bit [31:0] base, int unsigned bytes, int unsigned wrap_pct,
                             int unsigned narrow_pct, int unsigned partial_pct);
    int unsigned full_size;
    int unsigned nb;
    int unsigned total;
    int unsigned start;
    full_size = $clog2(data_bytes);
    this.write = write;
    id = 4'($urandom);
    size = 3'(($urandom_range(99) < narrow_pct) ? $urandom_range(full_size - 1, 0) : full_size);
    nb = 1 << size;
    if ($urandom_range(99) < wrap_pct) begin
      burst = BurstWrap;
      len = 8'((2 << $urandom_range(3, 0)) - 1);
      total = nb * beats();
      start = base + $urandom_range(bytes / total - 1, 0) * total;
      addr = start + $urandom_range(32'(len), 0) * nb;
    end else begin
      burst = BurstIncr;
      len = 8'($urandom_range(15, 0));
      total = nb * beats();
      start = base + $urandom_range((bytes - total) / nb, 0) * nb;
      // Stay inside one 4 KiB page.
      while (((start & 32'hfff) + total) > 32'h1000) begin
        len = len - 1;
        total = nb * beats();
      end
      addr = start;
      if (nb > 1 && $urandom_range(9) == 0) addr = start + $urandom_range(nb - 1, 0);
    end
    expected_resp = RespOkay;
    if (write) fill_write(partial_pct);
  endfunction

  function string sprint();
    return $sformatf(
      "%s id %0d addr 0x%08x len %0d size %0d burst %0d",
      write ? "write" : "read",
      id,
      addr,
      len,
      size,
      burst
    );
  endfunction
endclass
