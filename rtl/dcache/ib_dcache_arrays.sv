// ib_dcache_arrays: tag and data arrays of the D-cache, with the tag initialization walk.
//
// Per way one tag RAM (Sets entries of {parity, valid, tag}) and one data RAM (Sets x 8
// SECDED codewords), all one-port ib_ram_1p. A read (tag_rd_i, data_rd_i) reads every way at
// the given set or word; its entries are on tag_entry_o / data_code_o in the next cycle and
// hold until the next read. Writes go to the ways selected by tag_wr_i / data_wr_i. After
// reset the walk writes an invalid entry with good parity into every set of every way, one
// set a cycle (Sets cycles), while init_busy_o is high; callers issue nothing meanwhile.
// Latency: one cycle. Handshakes: none (the caller arbitrates one operation per cycle).
module ib_dcache_arrays #(
  parameter ib_pkg::ib_cfg_t Cfg = ib_pkg::IbCfgFtl,
  localparam int unsigned Ways = Cfg.DcacheWays,
  localparam int unsigned Sets = Cfg.DcacheBytes / (Cfg.DcacheWays * Cfg.DcacheLineBytes),
  localparam int unsigned SetBits = $clog2(Sets),
  localparam int unsigned TagBits = ib_dcache_pkg::LineAddrBits - SetBits,
  localparam int unsigned EntryBits = TagBits + 2
) (
  // ---------------------------------------------------------------- clock and reset
  input  logic                            clk_i,        // core clock
  input  logic                            rst_ni,       // asynchronous reset, active low
  output logic                            init_busy_o,  // initialization walk running
  // ---------------------------------------------------------------- tag arrays
  input  logic                            tag_rd_i,     // read every way at tag_set_i
  input  logic [Ways-1:0]                 tag_wr_i,     // write tag_wentry_i into these ways
  input  logic [SetBits-1:0]              tag_set_i,    // set of the read or write
  input  logic [EntryBits-1:0]            tag_wentry_i, // {parity, valid, tag}
  output logic [Ways-1:0][EntryBits-1:0]  tag_entry_o,  // entries of the last read
  // ---------------------------------------------------------------- data arrays
  input  logic                            data_rd_i,    // read every way at data_idx_i
  input  logic [Ways-1:0]                 data_wr_i,    // write data_wcode_i into these ways
  input  logic [SetBits+2:0]              data_idx_i,   // {set, word}
  input  ib_dcache_pkg::code_t            data_wcode_i, // SECDED codeword
  output ib_dcache_pkg::code_t [Ways-1:0] data_code_o   // codewords of the last read
);
  // A tag array above the flop limit goes to a 32-bit macro: pad the entry.
  localparam int unsigned FlopLimitBits = 4096;
  localparam int unsigned TagRamBits = (Sets * EntryBits > FlopLimitBits && EntryBits <= 32) ?
    32 : EntryBits;

  if (Ways < 1 || Ways > 8) begin : g_bad_ways
    $fatal(1, "ib_cfg_t.DcacheWays must be 1..8, is %0d", Ways);
  end
  if (Sets < 2) begin : g_bad_sets
    $fatal(1, "ib_cfg_t.DcacheBytes gives %0d sets, at least 2 are needed", Sets);
  end

  // ---------------------------------------------------------------- initialization walk
  logic               init_busy_q;
  logic [SetBits-1:0] init_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_busy_q <= 1'b1;
      init_set_q <= '0;
    end else if (init_busy_q) begin
      init_busy_q <= init_set_q != SetBits'(Sets - 1);
      init_set_q <= init_set_q + 1'b1;
    end
  end

  assign init_busy_o = init_busy_q;

  // ---------------------------------------------------------------- RAMs
  for (genvar w = 0; w < Ways; w++) begin : g_way
    logic                  tag_req;
    logic                  tag_we;
    logic [SetBits-1:0]    tag_addr;
    logic [TagRamBits-1:0] tag_wdata;
    logic [TagRamBits-1:0] tag_rdata;

    // An invalid entry of all zeros has even parity, so the walk writes zeros.
    assign tag_we = init_busy_q || tag_wr_i[w];
    assign tag_req = tag_we || tag_rd_i;
    assign tag_addr = init_busy_q ? init_set_q : tag_set_i;
    assign tag_wdata = init_busy_q ? '0 : TagRamBits'(tag_wentry_i);

    ib_ram_1p #(
      .Depth(Sets),
      .Width(TagRamBits)
    ) u_tag_ram (
      .clk_i  (clk_i),
      .req_i  (tag_req),
      .we_i   (tag_we),
      .addr_i (tag_addr),
      .wdata_i(tag_wdata),
      .rdata_o(tag_rdata)
    );

    assign tag_entry_o[w] = tag_rdata[EntryBits-1:0];

    ib_ram_1p #(
      .Depth(Sets * ib_dcache_pkg::LineWords),
      .Width(ib_dcache_pkg::CodeBits)
    ) u_data_ram (
      .clk_i  (clk_i),
      .req_i  (data_rd_i || data_wr_i[w]),
      .we_i   (data_wr_i[w]),
      .addr_i (data_idx_i),
      .wdata_i(data_wcode_i),
      .rdata_o(data_code_o[w])
    );

    if (TagRamBits > EntryBits) begin : g_pad_unused
      logic unused_pad;
      assign unused_pad = ^tag_rdata[TagRamBits-1:EntryBits];
    end
  end

`ifndef SYNTHESIS
  // verilog_format: off  (keeps the assertions laid out by hand)
  // Nothing but the walk uses the arrays while it runs; a read and a write never coincide.
  a_idle_during_init : assert property (@(posedge clk_i) disable iff (!rst_ni)
    init_busy_q |-> !(tag_rd_i || (|tag_wr_i) || data_rd_i || (|data_wr_i)));
  a_tag_rd_or_wr : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(tag_rd_i && (|tag_wr_i)));
  a_data_rd_or_wr : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(data_rd_i && (|data_wr_i)));
  a_init_done_stays : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !init_busy_q |=> !init_busy_q);
  // verilog_format: on
`endif

endmodule
