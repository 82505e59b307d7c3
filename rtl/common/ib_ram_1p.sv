// ib_ram_1p: synchronous one-port RAM of Depth words of Width bits, no write mask.
//
// A read (req_i && !we_i) returns mem[addr_i] on rdata_o in the next cycle; rdata_o then holds
// until the next read (writes and idle cycles leave it). A write (req_i && we_i) stores wdata_i.
// Default: behavioral model in the unpacked array mem (testbenches inject errors there).
// With `define IB_ASAP7: ASAP7 fakeram macros, chosen by Width; Depth a multiple of the macro
// depth is tiled by depth (read data muxed by a registered tile select), a Depth below the
// macro depth uses one macro partly. Sizes of 4096 bits or fewer, and widths no macro has,
// keep the behavioral model (flops), except an exact match of a small shape (64x25, the
// channel I-cache's tags). Macros hold no read data over writes or idle cycles, so a hold
// register behind them keeps rdata_o.
// Latency: one cycle. Handshakes: none (always ready).
module ib_ram_1p #(
  parameter int unsigned  Depth = 256,
  parameter int unsigned  Width = 32,
  localparam int unsigned AddrWidth = $clog2(Depth)
) (
  input  logic                 clk_i,     // clock
  input  logic                 req_i,     // access
  input  logic                 we_i,      // write (else read) when req_i
  input  logic [AddrWidth-1:0] addr_i,    // word address
  input  logic [Width-1:0]     wdata_i,   // write data
  output logic [Width-1:0]     rdata_o    // read data, one cycle after the read
);
  if (Depth < 2) begin : g_bad_depth
    $fatal(1, "ib_ram_1p: Depth must be at least 2, is %0d", Depth);
  end
  if (Width < 1) begin : g_bad_width
    $fatal(1, "ib_ram_1p: Width must be at least 1, is %0d", Width);
  end

`ifdef IB_ASAP7
  // ASAP7 one-port macros above 4096 bits, words x bits (area in um2 in doc/common.rst).
  localparam int unsigned NumMacros = 9;
  localparam int unsigned MacroWords[NumMacros] = '{2048, 256, 64, 256, 256, 256, 256, 128, 64};
  localparam int unsigned MacroBits[NumMacros] = '{39, 256, 256, 128, 64, 34, 32, 64, 25};
  localparam int unsigned FlopLimitBits = 4096;
  // Small shapes (from SmallFirst on), used only for an exact Depth x Width match, below the
  // flop limit too.
  localparam int unsigned SmallFirst = 8;

  // Index of the macro for Depth x Width, or -1 for the behavioral model: the deepest macro
  // of this width whose depth divides Depth, else the shallowest one deeper than Depth.
  function automatic int macro_select();
    int best;
    best = -1;
    for (int i = SmallFirst; i < NumMacros; i++) begin
      if (MacroBits[i] == Width && MacroWords[i] == Depth) return i;
    end
    if (Depth * Width <= FlopLimitBits) return -1;
    for (int i = 0; i < SmallFirst; i++) begin
      if (MacroBits[i] == Width && Depth >= MacroWords[i] && Depth % MacroWords[i] == 0) begin
        if (best < 0 || MacroWords[i] > MacroWords[best]) best = i;
      end
    end
    if (best >= 0) return best;
    for (int i = 0; i < SmallFirst; i++) begin
      if (MacroBits[i] == Width && Depth < MacroWords[i]) begin
        if (best < 0 || MacroWords[i] < MacroWords[best]) best = i;
      end
    end
    return best;
  endfunction

  localparam int MacroSel = macro_select();
`else
  localparam int MacroSel = -1;
`endif

  if (MacroSel < 0) begin : g_model
    // ---------------------------------------------------------------- behavioral model
    logic [Width-1:0] mem[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem[addr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        rdata_q <= mem[addr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

`ifdef IB_ASAP7
  if (MacroSel >= 0) begin : g_macro
    // ---------------------------------------------------------------- tiled macros
    localparam int unsigned TileWords = MacroWords[MacroSel];
    localparam int unsigned Tiles = (Depth > TileWords) ? Depth / TileWords : 1;
    localparam int unsigned TileAddrWidth = $clog2(TileWords);
    localparam int unsigned SelWidth = (Tiles > 1) ? $clog2(Tiles) : 1;

    logic [TileAddrWidth-1:0] tile_addr;
    logic [SelWidth-1:0]      tile_sel;
    logic [SelWidth-1:0]      tile_sel_q;   // tile of the last read
    logic                     read_q;       // macro output holds fresh read data
    logic [Width-1:0]         hold_q;       // read data kept over writes and idle cycles
    logic [Width-1:0]         tile_rdata[Tiles];

    assign tile_addr = TileAddrWidth'(addr_i);
    if (Tiles > 1) begin : g_sel
      assign tile_sel = addr_i[AddrWidth-1-:SelWidth];
    end else begin : g_no_sel
      assign tile_sel = '0;
    end

    for (genvar t = 0; t < Tiles; t++) begin : g_tile
      logic ce;
      assign ce = req_i && (tile_sel == SelWidth'(t));
      if (MacroSel == 0) begin : g_2048x39
        fakeram7_2048x39 u_macro (
          .clk    (clk_i),
          .ce_in  (ce),
          .we_in  (we_i),
          .addr_in(tile_addr),
          .wd_in  (wdata_i),
          .rd_out (tile_rdata[t])
        );
      end else if (MacroSel == 1) begin : g_256x256
        fakeram7_256x256 u_macro (
          .clk    (clk_i),
          .ce_in  (ce),
          .we_in  (we_i),
          .addr_in(tile_addr),
          .wd_in  (wdata_i),
          .rd_out (tile_rdata[t])
        );
      end else if (MacroSel == 2) begin : g_64x256
        fakeram7_64x256 u_macro (
          .clk    (clk_i),
          .ce_in  (ce),
          .we_in  (we_i),
          .addr_in(tile_addr),
          .wd_in  (wdata_i),
          .rd_out (tile_rdata[t])
        );
      end else if (MacroSel == 3) begin : g_256x128
        fakeram_256x128 u_macro (
          .clk    (clk_i),
          .ce_in  (ce),
          .we_in  (we_i),
          .addr_in(tile_addr),
          .wd_in  (wdata_i),
          .rd_out (tile_rdata[t])
        );
      end else if (MacroSel == 4) begin : g_256x64
        fakeram_256x64 u_macro (
          .clk    (clk_i),
          .ce_in  (ce),
          .we_in  (we_i),
          .addr_in(tile_addr),
          .wd_in  (wdata_i),
          .rd_out (tile_rdata[t])
        );
      end else if (MacroSel == 5) begin : g_256x34
        fakeram7_256x34 u_macro (
          .clk    (clk_i),
          .ce_in  (ce),
          .we_in  (we_i),
          .addr_in(tile_addr),
          .wd_in  (wdata_i),
          .rd_out (tile_rdata[t])
        );
      end else if (MacroSel == 6) begin : g_256x32
        fakeram7_256x32 u_macro (
          .clk    (clk_i),
          .ce_in  (ce),
          .we_in  (we_i),
          .addr_in(tile_addr),
          .wd_in  (wdata_i),
          .rd_out (tile_rdata[t])
        );
      end else if (MacroSel == 7) begin : g_128x64
        fakeram7_128x64 u_macro (
          .clk    (clk_i),
          .ce_in  (ce),
          .we_in  (we_i),
          .addr_in(tile_addr),
          .wd_in  (wdata_i),
          .rd_out (tile_rdata[t])
        );
      end else begin : g_64x25
        fakeram7_64x25 u_macro (
          .clk    (clk_i),
          .ce_in  (ce),
          .we_in  (we_i),
          .addr_in(tile_addr),
          .wd_in  (wdata_i),
          .rd_out (tile_rdata[t])
        );
      end
    end

    // Read bookkeeping: datapath flops, no reset (rdata_o is undefined before the first read).
    always_ff @(posedge clk_i) begin
      read_q <= req_i && !we_i;
      if (req_i && !we_i) begin
        tile_sel_q <= tile_sel;
      end
      if (read_q) begin
        hold_q <= rdata_o;
      end
    end

    assign rdata_o = read_q ? tile_rdata[tile_sel_q] : hold_q;
  end
`endif

`ifndef SYNTHESIS
  // verilog_format: off  (keeps the assertions laid out by hand)
  // Read data changes only in the cycle after a read (it holds over writes and idle cycles).
  logic read_q_chk;
  always_ff @(posedge clk_i) begin
    read_q_chk <= req_i && !we_i;
  end
  a_rdata_held : assert property (@(posedge clk_i) ##1 !read_q_chk |-> $stable(rdata_o));
  a_addr_known : assert property (@(posedge clk_i) req_i |-> !$isunknown({we_i, addr_i}));
  // verilog_format: on
`endif

endmodule
