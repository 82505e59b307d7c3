// ib_icache_arrays: tag and data arrays of the I-cache, one tag array and two data arrays (the
// low and high 32-bit word of each 64-bit block) per way, each an ib_ram_1p.
//
// Tag entries are TagCwBits wide; a tag array above the flop limit of 4,096 bits is padded to
// the width of the 32-bit macro, one of 64 sets to the 64x25 macro (the pad bits are written
// zero and not read). Data words are 34 bits: the word and one parity bit per halfword.
// Requests are per way; the write enable, address and write data are shared by the ways.
// Latency: read data one cycle after a read, held until the next read of the array.
// Handshakes: none.
module ib_icache_arrays #(
  parameter int unsigned  Ways = 4,
  parameter int unsigned  Sets = 256,
  parameter int unsigned  TagCwBits = 21,
  localparam int unsigned DataCwBits = 34,
  localparam int unsigned SetBits = $clog2(Sets),
  localparam int unsigned DataAddrBits = SetBits + 2
) (
  input  logic                                clk_i,
  // Tag arrays
  input  logic [Ways-1:0]                     tag_req_i,
  input  logic                                tag_we_i,
  input  logic [SetBits-1:0]                  tag_addr_i,
  input  logic [TagCwBits-1:0]                tag_wdata_i,
  output logic [Ways-1:0][TagCwBits-1:0]      tag_rdata_o,
  // Data arrays: [1] the high word, [0] the low word of the block
  input  logic [Ways-1:0]                     data_req_i,
  input  logic                                data_we_i,
  input  logic [DataAddrBits-1:0]             data_addr_i,
  input  logic [1:0][DataCwBits-1:0]          data_wdata_i,
  output logic [Ways-1:0][1:0][DataCwBits-1:0] data_rdata_o
);
  // Tags above the flop limit go to the 32-bit macro; 64 sets of up to 25 bits (channel) to the
  // 64x25 macro, so that no tag array is built of flops.
  localparam int unsigned SmallTagBits = 25;
  localparam int unsigned TagRamBits = (Sets * TagCwBits > 4096) ? 32 :
                                       (Sets == 64 && TagCwBits <= SmallTagBits) ? SmallTagBits :
                                       TagCwBits;

  if (TagCwBits > 32) begin : g_bad_tag
    $fatal(1, "ib_icache_arrays: TagCwBits must be at most 32, is %0d", TagCwBits);
  end

  for (genvar w = 0; w < Ways; w++) begin : g_way
    logic [TagRamBits-1:0] tag_ram_rdata;

    ib_ram_1p #(
      .Depth(Sets),
      .Width(TagRamBits)
    ) u_tag (
      .clk_i  (clk_i),
      .req_i  (tag_req_i[w]),
      .we_i   (tag_we_i),
      .addr_i (tag_addr_i),
      .wdata_i(TagRamBits'(tag_wdata_i)),
      .rdata_o(tag_ram_rdata)
    );

    assign tag_rdata_o[w] = tag_ram_rdata[TagCwBits-1:0];
    if (TagRamBits > TagCwBits) begin : g_pad
      logic unused_pad;
      assign unused_pad = ^tag_ram_rdata[TagRamBits-1:TagCwBits];
    end

    for (genvar h = 0; h < 2; h++) begin : g_half
      ib_ram_1p #(
        .Depth(Sets * 4),
        .Width(DataCwBits)
      ) u_data (
        .clk_i  (clk_i),
        .req_i  (data_req_i[w]),
        .we_i   (data_we_i),
        .addr_i (data_addr_i),
        .wdata_i(data_wdata_i[h]),
        .rdata_o(data_rdata_o[w][h])
      );
    end
  end

endmodule
