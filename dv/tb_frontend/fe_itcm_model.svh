// fe_itcm_model: the instruction memories seen by the frontend's two fetch ports.
//
// ITCM port: ready is low with probability busy_percent (a bank busy with a data access or
// the scrubber); a granted request is answered exactly one cycle later with the 64-bit block
// of the program image, ecc_err per 32-bit word from the image's bad words (the data of such a
// word is corrupted) and bus_err from its bad blocks. Requests must be 8-byte aligned and inside
// ITCM. A single-bit error is corrected by the ITCM controller before this port and leaves no
// mark in the response, so it is not modelled here. I-cache port: random ready, answers in
// order after icache_min_latency (1) to icache_max_latency cycles, with bus_err set on every
// block (the default) or, with icache_data, like the ITCM port (image; a bad word or a bad
// block answers bus_err for the word or the block). Each response carries its request's tag.
// icache_kill drops every request accepted up to and including the cycle it is high.
class fe_itcm_model;

  typedef struct {
    logic [31:0] addr;
    logic [1:0]  tag;
    longint      due;
  } ic_req_t;

  virtual fe_if vif;
  fe_program    prog;
  int unsigned  busy_percent;
  int unsigned  icache_busy_percent;
  int unsigned  icache_min_latency;
  int unsigned  icache_max_latency;
  bit           icache_data;
  bit           rsp_pending;
  logic [31:0]  rsp_addr;
  ic_req_t      ic_queue[$];
  bit           ic_rsp_driven;
  int unsigned  grants;
  int unsigned  icache_grants;
  int unsigned  errors;

  function new(virtual fe_if vif, fe_program prog);
    this.vif = vif;
    this.prog = prog;
    busy_percent = 0;
    icache_busy_percent = 30;
    icache_min_latency = 1;
    icache_max_latency = 4;
    icache_data = 1'b0;
    grants = 0;
    icache_grants = 0;
    errors = 0;
    reset();
  endfunction

  function void reset();
    rsp_pending = 1'b0;
    ic_queue.delete();
    ic_rsp_driven = 1'b0;
  endfunction

  function ib_fetch_rsp_t block_rsp(logic [31:0] addr);
    ib_fetch_rsp_t r;
    logic [31:0] a;
    a = {addr[31:3], 3'b000};
    r.data = prog.read_block(a);
    r.ecc_err[0] = prog.bad_word.exists(a);
    r.ecc_err[1] = prog.bad_word.exists(a + 4);
    r.bus_err = prog.bad_block.exists(a);
    if (r.ecc_err[0]) r.data[31:0] ^= 32'h0000_8001 << $urandom_range(0, 14);
    if (r.ecc_err[1]) r.data[63:32] ^= 32'h0000_8001 << $urandom_range(0, 14);
    if (r.bus_err) r.data = {$urandom(), $urandom()};
    return r;
  endfunction

  // Inputs for this cycle
  function void drive(longint cycle);
    ib_fetch_rsp_t r;
    vif.itcm_rsp_valid = rsp_pending;
    vif.itcm_rsp = rsp_pending ? block_rsp(rsp_addr) : '0;
    vif.itcm_req_ready = ($urandom_range(0, 99) >= busy_percent);
    vif.icache_req_ready = ($urandom_range(0, 99) >= icache_busy_percent);
    ic_rsp_driven = (ic_queue.size() > 0) && (ic_queue[0].due <= cycle);
    vif.icache_rsp_valid = ic_rsp_driven;
    if (ic_rsp_driven && icache_data) begin
      r = block_rsp(ic_queue[0].addr);
      vif.icache_rsp.data = r.data;
      vif.icache_rsp.bus_err = r.ecc_err | {2{r.bus_err}};
      vif.icache_rsp.tag = ic_queue[0].tag;
    end else if (ic_rsp_driven) begin
      vif.icache_rsp.data = {$urandom(), $urandom()};
      vif.icache_rsp.bus_err = 2'b11;
      vif.icache_rsp.tag = ic_queue[0].tag;
    end else begin
      vif.icache_rsp = '0;
    end
  endfunction

  // Outputs of this cycle
  function void sample (longint cycle);
    rsp_pending = vif.itcm_req_valid && vif.itcm_req_ready;
    rsp_addr = vif.itcm_req.addr;
    if (rsp_pending) begin
      grants++;
      if (vif.itcm_req.addr[2:0] != 3'b000 || !prog.in_itcm(vif.itcm_req.addr)) begin
        errors++;
        $display("ERROR itcm: request address %08h not an aligned ITCM block at cycle %0d",
                 vif.itcm_req.addr, cycle);
      end
    end
    if (ic_rsp_driven) void'(ic_queue.pop_front());
    if (vif.icache_req_valid && vif.icache_req_ready) begin
      icache_grants++;
      ic_queue.push_back(
        '{addr: vif.icache_req.addr, tag: vif.icache_req.tag,
        due: cycle + longint'($urandom_range(icache_min_latency, icache_max_latency))});
      if (vif.icache_req.addr[2:0] != 3'b000 || prog.in_itcm(vif.icache_req.addr)) begin
        errors++;
        $display("ERROR icache port: request address %08h not an aligned block outside ITCM",
                 vif.icache_req.addr);
      end
    end
    // The kill drops the requests of this cycle too.
    if (vif.icache_kill) ic_queue.delete();
  endfunction
endclass
