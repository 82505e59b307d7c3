// ib_icache_port: the I-cache arrays and the schedule of their one port.
//
// Each cycle the port goes, highest priority first, to: the tag walk (every way of walk_set_i
// written invalid), a parity invalidation (one way's tag), a refill write (one 64-bit block of
// wr_way_i, its two words with their halfword parity, and in the last block the tag; a
// pending prefetch probe reads the tags in the same cycle when no tag is written), a re-read
// of the lookup, the incoming request, a prefetch probe (tags only). The write codewords are
// formed here, with the write injections (inj_wr_*) applied. Read data as ib_icache_arrays:
// one cycle after the read, held until the next read. Handshakes: none (the caller grants).
module ib_icache_port #(
  parameter  int unsigned Ways = 4,
  parameter  int unsigned Sets = 256,
  localparam int unsigned SetBits = $clog2(Sets),
  localparam int unsigned OffBits = 5,
  localparam int unsigned LineBits = 32 - OffBits,
  localparam int unsigned TagBits = LineBits - SetBits,
  localparam int unsigned TagCwBits = TagBits + 2,
  localparam int unsigned DataCwBits = 34,
  localparam int unsigned WaysBits = (Ways > 1) ? $clog2(Ways) : 1
) (
  input  logic                                 clk_i,
  // Writers, in priority order
  input  logic                                 walk_active_i,
  input  logic [SetBits-1:0]                   walk_set_i,
  input  logic                                 inval_valid_i,
  input  logic [SetBits-1:0]                   inval_set_i,
  input  logic [WaysBits-1:0]                  inval_way_i,
  input  logic                                 wr_valid_i,     // refill block (granted)
  input  logic [LineBits-1:0]                  wr_line_i,
  input  logic [WaysBits-1:0]                  wr_way_i,
  input  logic [1:0]                           wr_blk_i,
  input  logic [63:0]                          wr_data_i,
  input  logic                                 wr_last_i,      // the tag is written too
  input  logic                                 inj_wr_data_i,  // flip inj_data_mask_i
  input  logic                                 inj_data_hi_i,  // in the high word
  input  logic [DataCwBits-1:0]                inj_data_mask_i,
  input  logic                                 inj_wr_tag_i,   // flip inj_tag_mask_i
  input  logic [TagCwBits-1:0]                 inj_tag_mask_i,
  // Readers
  input  logic                                 lk_reread_i,    // the lookup, at lk_addr_i
  input  logic [31:0]                          lk_addr_i,
  input  logic                                 accept_i,       // the request, at req_addr_i
  input  logic [31:0]                          req_addr_i,
  input  logic                                 pf_read_i,      // the probe, at pf_line_i
  input  logic [LineBits-1:0]                  pf_line_i,
  // Read data
  output logic [Ways-1:0][TagCwBits-1:0]       tag_rdata_o,
  output logic [Ways-1:0][1:0][DataCwBits-1:0] data_rdata_o
);
  localparam int unsigned DataAddrBits = SetBits + 2;

  typedef logic [TagCwBits-1:0] tag_cw_t;
  typedef logic [DataCwBits-1:0] data_cw_t;
  typedef logic [TagBits-1:0] tag_t;
  typedef logic [SetBits-1:0] set_t;

  function automatic tag_cw_t tag_cw(logic valid, tag_t tag);
    return {^{valid, tag}, valid, tag};
  endfunction

  function automatic data_cw_t data_cw(logic [31:0] word);
    return {^word[31:16], ^word[15:0], word};
  endfunction

  logic [Ways-1:0]         tag_req;
  logic                    tag_we;
  set_t                    tag_addr;
  tag_cw_t                 tag_wdata;
  logic [Ways-1:0]         data_req;
  logic                    data_we;
  logic [DataAddrBits-1:0] data_addr;
  data_cw_t [1:0]          data_wdata;
  set_t                    lk_set;
  set_t                    req_set;

  assign lk_set = lk_addr_i[OffBits+:SetBits];
  assign req_set = req_addr_i[OffBits+:SetBits];

  // Fetch-block offsets and the tags of the read addresses are not used here.
  logic unused_addr;
  assign unused_addr = ^{lk_addr_i[31:OffBits+SetBits], lk_addr_i[2:0],
                         req_addr_i[31:OffBits+SetBits], req_addr_i[2:0],
                         pf_line_i[LineBits-1:SetBits]};

  always_comb begin
    data_wdata[0] = data_cw(wr_data_i[31:0]);
    data_wdata[1] = data_cw(wr_data_i[63:32]);
    if (inj_wr_data_i) begin
      data_wdata[inj_data_hi_i] = data_wdata[inj_data_hi_i] ^ inj_data_mask_i;
    end
    tag_wdata = tag_cw(1'b0, '0);
    if (!walk_active_i && !inval_valid_i) begin
      tag_wdata = tag_cw(1'b1, wr_line_i[LineBits-1-:TagBits]);
      if (inj_wr_tag_i) begin
        tag_wdata = tag_wdata ^ inj_tag_mask_i;
      end
    end
  end

  always_comb begin
    tag_req = '0;
    tag_we = 1'b0;
    tag_addr = lk_set;
    data_req = '0;
    data_we = 1'b0;
    data_addr = {lk_set, lk_addr_i[4:3]};
    if (walk_active_i) begin
      tag_req = '1;
      tag_we = 1'b1;
      tag_addr = walk_set_i;
    end else if (inval_valid_i) begin
      tag_req[inval_way_i] = 1'b1;
      tag_we = 1'b1;
      tag_addr = inval_set_i;
    end else if (wr_valid_i) begin
      data_req[wr_way_i] = 1'b1;
      data_we = 1'b1;
      data_addr = {wr_line_i[SetBits-1:0], wr_blk_i};
      tag_req[wr_way_i] = wr_last_i;
      tag_we = wr_last_i;
      tag_addr = wr_line_i[SetBits-1:0];
      if (pf_read_i) begin
        tag_req = '1;
        tag_addr = pf_line_i[SetBits-1:0];
      end
    end else if (lk_reread_i) begin
      tag_req = '1;
      data_req = '1;
    end else if (accept_i) begin
      tag_req = '1;
      data_req = '1;
      tag_addr = req_set;
      data_addr = {req_set, req_addr_i[4:3]};
    end else if (pf_read_i) begin
      tag_req = '1;
      tag_addr = pf_line_i[SetBits-1:0];
    end
  end

  ib_icache_arrays #(
    .Ways     (Ways),
    .Sets     (Sets),
    .TagCwBits(TagCwBits)
  ) u_arrays (
    .clk_i       (clk_i),
    .tag_req_i   (tag_req),
    .tag_we_i    (tag_we),
    .tag_addr_i  (tag_addr),
    .tag_wdata_i (tag_wdata),
    .tag_rdata_o (tag_rdata_o),
    .data_req_i  (data_req),
    .data_we_i   (data_we),
    .data_addr_i (data_addr),
    .data_wdata_i(data_wdata),
    .data_rdata_o(data_rdata_o)
  );

`ifndef SYNTHESIS
  // verilog_format: off  (keeps the assertions laid out by hand)
  // One writer a cycle: a write never meets a data read (of the lookup or the request).
  a_write_alone : assert property (@(posedge clk_i)
                                   (walk_active_i || inval_valid_i || wr_valid_i) |->
                                   !(data_req != '0 && !data_we));
  // A probe read inside a refill write uses the tag port only when no tag is written.
  a_probe_in_write : assert property (@(posedge clk_i)
                                      wr_valid_i && pf_read_i && !walk_active_i &&
                                      !inval_valid_i |-> !wr_last_i);
  // verilog_format: on
`endif

endmodule
