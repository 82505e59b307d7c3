// tb_dcache_axi_mem: AXI4 slave memory model for the D-cache bench.
//
// Byte memory (an associative array; an unwritten byte reads init_byte(addr)). Reads and
// writes take a random latency of 0..max_lat_i cycles; R bursts of different IDs are
// returned in random order, those of one ID in order; B responses likewise. A write reaches
// the memory when its B response is sent, so writes of different IDs complete in random
// order (a stale copy written last is caught) and a read sees a write only after its B.
// Ready signals
// drop at random when backpressure_i is set. Accesses to [err_base_i, err_base_i + 256)
// answer SLVERR, in its upper half DECERR (writes there change nothing). INCR and WRAP
// bursts, narrow beats.
module tb_dcache_axi_mem #(
  parameter int unsigned DataW = 64,
  parameter int unsigned IdW = 4
) (
  input  logic               clk_i,
  input  logic               rst_ni,
  input  int unsigned        max_lat_i,
  input  logic               backpressure_i,
  input  logic [31:0]        err_base_i,
  // AR
  input  logic               ar_valid_i,
  input  logic [IdW-1:0]     ar_id_i,
  input  logic [31:0]        ar_addr_i,
  input  logic [7:0]         ar_len_i,
  input  logic [2:0]         ar_size_i,
  input  logic [1:0]         ar_burst_i,
  output logic               ar_ready_o,
  // R
  output logic               r_valid_o,
  output logic [IdW-1:0]     r_id_o,
  output logic [DataW-1:0]   r_data_o,
  output logic [1:0]         r_resp_o,
  output logic               r_last_o,
  input  logic               r_ready_i,
  // AW
  input  logic               aw_valid_i,
  input  logic [IdW-1:0]     aw_id_i,
  input  logic [31:0]        aw_addr_i,
  input  logic [7:0]         aw_len_i,
  input  logic [2:0]         aw_size_i,
  input  logic [1:0]         aw_burst_i,
  output logic               aw_ready_o,
  // W
  input  logic               w_valid_i,
  input  logic [DataW-1:0]   w_data_i,
  input  logic [DataW/8-1:0] w_strb_i,
  input  logic               w_last_i,
  output logic               w_ready_o,
  // B
  output logic               b_valid_o,
  output logic [IdW-1:0]     b_id_o,
  output logic [1:0]         b_resp_o,
  input  logic               b_ready_i
);
  localparam int unsigned Bytes = DataW / 8;

  typedef struct {
    logic [IdW-1:0] id;
    logic [31:0]    addr;
    int unsigned    len;
    int unsigned    size;
    logic [1:0]     burst;
    longint         ready_at;
    logic [31:0]    wr_addr[$];  // a write's bytes, stored when its B response is sent
    logic [7:0]     wr_data[$];
  } burst_t;

  typedef struct {
    logic [DataW-1:0]   data;
    logic [DataW/8-1:0] strb;
    logic               last;
  } wbeat_t;

  logic [7:0] mem[logic [31:0]];
  wbeat_t     wq[$];
  longint     cycle;
  burst_t     rq[$];
  burst_t     awq[$];
  burst_t     bq[$];
  burst_t     cur_r;
  bit         r_busy;
  int unsigned r_beat;
  int unsigned w_beat;
  int unsigned reads_accepted;
  int unsigned writes_accepted;

  function automatic logic [7:0] init_byte(logic [31:0] addr);
    logic [31:0] h;
    h = addr * 32'h9E37_79B1;
    return h[23:16] ^ h[7:0] ^ addr[7:0];
  endfunction

  function automatic logic [7:0] read_byte(logic [31:0] addr);
    if (mem.exists(addr)) return mem[addr];
    return init_byte(addr);
  endfunction

  function automatic bit in_err(logic [31:0] addr);
    return addr >= err_base_i && addr < err_base_i + 256;
  endfunction

  // Address of beat n of a burst (AXI4 INCR and WRAP).
  function automatic logic [31:0] beat_addr(burst_t b, int unsigned n);
    logic [31:0] aligned;
    logic [31:0] total;
    logic [31:0] lower;
    logic [31:0] a;
    aligned = b.addr & ~((32'd1 << b.size) - 1);
    if (n == 0) return b.addr;
    a = aligned + n * (32'd1 << b.size);
    if (b.burst == 2'b10) begin
      total = (b.len + 1) * (32'd1 << b.size);
      lower = b.addr & ~(total - 1);
      a = lower + ((aligned - lower + n * (32'd1 << b.size)) & (total - 1));
    end
    return a;
  endfunction

  function automatic int unsigned rand_lat();
    return (max_lat_i == 0) ? 0 : $urandom_range(max_lat_i, 0);
  endfunction

  // Pick the oldest burst of a random ID among those whose latency has passed.
  function automatic int pick(ref burst_t q[$]);
    int cands[$];
    for (int i = 0; i < q.size(); i++) begin
      bit older_same_id;
      older_same_id = 1'b0;
      for (int j = 0; j < i; j++) if (q[j].id == q[i].id) older_same_id = 1'b1;
      if (!older_same_id && q[i].ready_at <= cycle) cands.push_back(i);
    end
    if (cands.size() == 0) return -1;
    return cands[$urandom_range(cands.size()-1, 0)];
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle <= 0;
      ar_ready_o <= 1'b0;
      aw_ready_o <= 1'b0;
      w_ready_o <= 1'b0;
      r_valid_o <= 1'b0;
      b_valid_o <= 1'b0;
      r_busy <= 1'b0;
      r_beat <= 0;
      w_beat = 0;
      wq.delete();
      rq.delete();
      awq.delete();
      bq.delete();
      reads_accepted <= 0;
      writes_accepted <= 0;
    end else begin
      cycle <= cycle + 1;
      // ---------------------------------------------------------- AR
      if (ar_valid_i && ar_ready_o) begin
        burst_t b;
        b.id = ar_id_i;
        b.addr = ar_addr_i;
        b.len = 32'(ar_len_i);
        b.size = 32'(ar_size_i);
        b.burst = ar_burst_i;
        b.ready_at = cycle + longint'(rand_lat());
        rq.push_back(b);
        reads_accepted <= reads_accepted + 1;
      end
      ar_ready_o <= backpressure_i ? ($urandom_range(3, 0) != 0) : 1'b1;
      // ---------------------------------------------------------- R
      begin
        bit consumed;
        bit busy;
        int unsigned beat;
        consumed = r_valid_o && r_ready_i;
        busy = r_busy;
        beat = r_beat;
        if (consumed) begin
          if (r_last_o) busy = 1'b0;
          else beat = beat + 1;
        end
        if (!r_valid_o || consumed) begin
          r_valid_o <= 1'b0;
          if (!(backpressure_i && $urandom_range(3, 0) == 0)) begin
            if (busy) begin
              drive_r(cur_r, beat);
            end else begin
              int i;
              i = pick(rq);
              if (i >= 0) begin
                cur_r = rq[i];
                rq.delete(i);
                busy = 1'b1;
                beat = 0;
                drive_r(cur_r, 0);
              end
            end
          end
        end
        r_busy <= busy;
        r_beat <= beat;
      end
      // ---------------------------------------------------------- AW
      if (aw_valid_i && aw_ready_o) begin
        burst_t b;
        b.id = aw_id_i;
        b.addr = aw_addr_i;
        b.len = 32'(aw_len_i);
        b.size = 32'(aw_size_i);
        b.burst = aw_burst_i;
        b.ready_at = 0;
        awq.push_back(b);
        writes_accepted <= writes_accepted + 1;
      end
      aw_ready_o <= backpressure_i ? ($urandom_range(3, 0) != 0) : 1'b1;
      // ---------------------------------------------------------- W (in AW order)
      // W beats may come before their AW: they wait in wq.
      if (w_valid_i && w_ready_o) begin
        wbeat_t wb;
        wb.data = w_data_i;
        wb.strb = w_strb_i;
        wb.last = w_last_i;
        wq.push_back(wb);
      end
      while (awq.size() != 0 && wq.size() != 0) begin
        burst_t b;
        wbeat_t wb;
        logic [31:0] a;
        logic [31:0] base;
        b = awq[0];
        wb = wq.pop_front();
        a = beat_addr(b, w_beat);
        base = a & ~32'(Bytes - 1);
        for (int k = 0; k < Bytes; k++) begin
          if (wb.strb[k] && !in_err(base + k)) begin
            awq[0].wr_addr.push_back(base + k);
            awq[0].wr_data.push_back(wb.data[8*k+:8]);
          end
        end
        b = awq[0];
        if (wb.last != (w_beat == b.len)) begin
          $display("FAIL tb_dcache_axi_mem: WLAST on beat %0d of %0d", w_beat, b.len + 1);
          $finish;
        end
        if (wb.last) begin
          b.ready_at = cycle + longint'(rand_lat());
          b.burst = in_err(b.addr) ? (b.addr[7] ? 2'b11 : 2'b10) : 2'b00;  // the response
          bq.push_back(b);
          void'(awq.pop_front());
          w_beat = 0;
        end else begin
          w_beat = w_beat + 1;
        end
      end
      w_ready_o <= backpressure_i ? ($urandom_range(3, 0) != 0) : 1'b1;
      // ---------------------------------------------------------- B
      if (b_valid_o && b_ready_i) b_valid_o <= 1'b0;
      if (!(b_valid_o && !b_ready_i)) begin
        int i;
        i = pick(bq);
        if (i >= 0) begin
          b_valid_o <= 1'b1;
          b_id_o <= bq[i].id;
          b_resp_o <= bq[i].burst;
          foreach (bq[i].wr_addr[k]) mem[bq[i].wr_addr[k]] = bq[i].wr_data[k];
          bq.delete(i);
        end
      end
    end
  end

  task automatic drive_r(burst_t b, int unsigned n);
    logic [31:0] a;
    logic [31:0] base;
    a = beat_addr(b, n);
    base = a & ~32'(Bytes - 1);
    r_valid_o <= 1'b1;
    r_id_o <= b.id;
    r_last_o <= n == b.len;
    r_resp_o <= in_err(b.addr) ? (b.addr[7] ? 2'b11 : 2'b10) : 2'b00;
    for (int k = 0; k < Bytes; k++) r_data_o[8*k+:8] <= read_byte(base + k);
  endtask

endmodule
