// tb_icache_mem: AXI4 read-only memory model behind the I-cache's instruction master.
//
// ARREADY is random (ar_ready_percent). Each accepted burst waits a random latency (1 to
// max_latency cycles) and is then returned beat by beat; bursts of different IDs are
// interleaved at random beat by beat, bursts of one ID stay in order. INCR and WRAP bursts
// are checked (length one line, full-width beats, aligned, cacheable instruction access).
// Data comes from the independent image word(addr, version) of tb_icache_pkg; lines listed in
// bad_line answer SLVERR (or DECERR for odd line numbers) on every beat.
module tb_icache_mem #(
  parameter int unsigned DataW = 64,
  parameter type axi_req_t = logic,
  parameter type axi_rsp_t = logic
) (
  input  logic     clk_i,
  input  logic     rst_ni,
  input  axi_req_t axi_req_i,
  output axi_rsp_t axi_rsp_o
);
  import tb_icache_pkg::*;

  localparam int unsigned BeatBytes = DataW / 8;
  localparam int unsigned Beats = 32 / BeatBytes;

  typedef struct {
    logic [3:0]  id;
    logic [31:0] addr;
    logic [1:0]  burst;
    int unsigned beat;
    longint      due;
  } burst_t;

  int unsigned ar_ready_percent = 70;
  int unsigned max_latency = 12;
  int unsigned version = 0;
  bit          bad_line[logic [26:0]];
  int unsigned errors;
  int unsigned bursts;
  int unsigned max_outstanding;
  int unsigned interleaved;  // beats of one burst sent between beats of another
  bit          trace = $test$plusargs("trace");

  burst_t  pending[16][$];
  longint  cycle;
  logic [3:0] last_id;
  // Counters and bookkeeping start at zero (no reset of bench variables).
  initial begin
    errors = 0;
    bursts = 0;
    max_outstanding = 0;
    interleaved = 0;
    cycle = 0;
    last_id = '0;
  end
  logic    ar_ready_q;
  logic    r_valid_q;
  logic [3:0] r_id_q;
  logic [DataW-1:0] r_data_q;
  logic [1:0] r_resp_q;
  logic    r_last_q;

  always_comb begin
    axi_rsp_o = '0;
    axi_rsp_o.ar_ready = ar_ready_q;
    axi_rsp_o.r_valid = r_valid_q;
    axi_rsp_o.r.id = r_id_q;
    axi_rsp_o.r.data = r_data_q;
    axi_rsp_o.r.resp = r_resp_q;
    axi_rsp_o.r.last = r_last_q;
  end

  function automatic logic [31:0] beat_addr(burst_t b);
    logic [31:0] base;
    base = {b.addr[31:5], 5'b0};
    if (b.burst == 2'b10) begin
      return base + ((32'(b.addr[4:0]) + b.beat * BeatBytes) % 32);
    end
    return b.addr + b.beat * BeatBytes;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < 16; i++) pending[i].delete();
      ar_ready_q <= 1'b0;
      r_valid_q <= 1'b0;
      r_id_q <= '0;
      r_data_q <= '0;
      r_resp_q <= '0;
      r_last_q <= 1'b0;
    end else begin
      int unsigned open;
      int unsigned due_ids[$];
      cycle <= cycle + 1;
      ar_ready_q <= ($urandom_range(0, 99) < ar_ready_percent);
      if (axi_req_i.ar_valid && ar_ready_q) begin
        burst_t b;
        b.id = axi_req_i.ar.id;
        b.addr = axi_req_i.ar.addr;
        b.burst = axi_req_i.ar.burst;
        b.beat = 0;
        b.due = cycle + longint'($urandom_range(1, max_latency));
        bursts++;
        if (axi_req_i.ar.len != 8'(Beats - 1) || axi_req_i.ar.size != 3'($clog2(
            BeatBytes
          )) || axi_req_i.ar.addr[$clog2(
            BeatBytes
          )-1:0] != '0 || axi_req_i.ar.cache != 4'b1111 || axi_req_i.ar.prot[2] != 1'b1 ||
            axi_req_i.ar.lock ||
            !(axi_req_i.ar.burst == 2'b10 ||
              (axi_req_i.ar.burst == 2'b01 && axi_req_i.ar.addr[4:0] == 5'd0))) begin
          errors++;
          $display("ERROR mem: bad AR addr %08h len %0d size %0d burst %0d cache %b prot %b",
                   axi_req_i.ar.addr, axi_req_i.ar.len, axi_req_i.ar.size, axi_req_i.ar.burst,
                   axi_req_i.ar.cache, axi_req_i.ar.prot);
        end
        if (pending[b.id].size() != 0) begin
          errors++;
          $display("ERROR mem: ID %0d reused while its burst is outstanding", b.id);
        end
        pending[b.id].push_back(b);
        if (trace) $display("%0d AR id %0d addr %08h burst %0d", cycle, b.id, b.addr, b.burst);
      end
      open = 0;
      due_ids.delete();
      for (int i = 0; i < 16; i++) begin
        open += pending[i].size();
        if (pending[i].size() != 0 && pending[i][0].due <= cycle) due_ids.push_back(i);
      end
      if (open > max_outstanding) max_outstanding <= open;
      r_valid_q <= 1'b0;
      if (due_ids.size() != 0) begin
        int unsigned pick;
        burst_t b;
        logic [31:0] a;
        pick = due_ids[$urandom_range(0, due_ids.size() - 1)];
        b = pending[pick][0];
        a = beat_addr(b);
        if (b.beat != 0 && pick != 32'(last_id)) interleaved++;
        last_id <= 4'(pick);
        if (trace) $display("%0d R id %0d beat %0d addr %08h", cycle, b.id, b.beat, a);
        r_valid_q <= 1'b1;
        r_id_q <= b.id;
        for (int w = 0; w < BeatBytes / 4; w++) begin
          r_data_q[32*w+:32] <= image_word(a + 4 * w, version);
        end
        r_resp_q <= bad_line.exists(a[31:5]) ? (a[5] ? 2'b11 : 2'b10) : 2'b00;
        r_last_q <= (b.beat == Beats - 1);
        void'(pending[pick].pop_front());
        if (b.beat != Beats - 1) begin
          b.beat = b.beat + 1;
          pending[pick].push_front(b);
        end
      end
    end
  end
endmodule
