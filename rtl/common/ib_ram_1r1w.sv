// ib_ram_1r1w: synchronous RAM of Depth words of Width bits, one read and one write port.
//
// A read (rd_req_i) returns the word at rd_addr_i on rd_data_o in the next cycle; with HoldData
// rd_data_o then holds until the next read, without it rd_data_o is defined only in the cycle
// after a read (for a user that uses read data only there). A write (wr_req_i) stores the
// whole word wr_data_i at wr_addr_i (no write mask). A read and a write of one address in one
// cycle return the old word. Default: behavioral model in the unpacked array mem.
// With `define IB_ASAP7 and more than FlopMaxBits bits: the ASAP7 fakeregfile macro shape of
// least total area, tiled by depth (the upper address bits select the tile, a registered tile
// select picks the read data; a Depth below the macro's uses one macro partly, upper address
// bits tied to 0) and by width (unused data bits written as 0, read and dropped); the macros'
// write mask is tied to all ones, their read port taken as read-before-write on a shared clock,
// a hold register behind them with HoldData. Arrays of FlopMaxBits bits or fewer keep the
// behavioral model (flops), which always holds.
// Latency: one cycle. Handshakes: none (always ready).
module ib_ram_1r1w #(
  parameter int unsigned  Depth = 32,
  parameter int unsigned  Width = 32,
  // Arrays of at most this many bits stay flops (used with IB_ASAP7 only).
  /* verilator lint_off UNUSEDPARAM */
  parameter int unsigned  FlopMaxBits = 4096,
  /* verilator lint_on UNUSEDPARAM */
  // Read data held over cycles without a read (behind macros: a hold register).
  parameter bit           HoldData = 1'b1,
  localparam int unsigned AddrWidth = $clog2(Depth)
) (
  // ---------------------------------------------------------------- clock
  input  logic                 clk_i,       // clock of both ports
  // ---------------------------------------------------------------- read port
  input  logic                 rd_req_i,    // read
  input  logic [AddrWidth-1:0] rd_addr_i,   // read word address
  output logic [Width-1:0]     rd_data_o,   // read data, one cycle after the read
  // ---------------------------------------------------------------- write port
  input  logic                 wr_req_i,    // write
  input  logic [AddrWidth-1:0] wr_addr_i,   // write word address
  input  logic [Width-1:0]     wr_data_i    // write data
);
  if (Depth < 2) begin : g_bad_depth
    $fatal(1, "ib_ram_1r1w: Depth must be at least 2, is %0d", Depth);
  end
  if (Width < 1) begin : g_bad_width
    $fatal(1, "ib_ram_1r1w: Width must be at least 1, is %0d", Width);
  end

`ifdef IB_ASAP7
  // ASAP7 1R1W macros, words x bits, and their areas in 0.001 um2 (Liberty files).
  localparam int unsigned NumMacros = 3;
  localparam int unsigned MacroWords[NumMacros] = '{128, 64, 32};
  localparam int unsigned MacroBits[NumMacros] = '{64, 64, 46};
  localparam longint unsigned MacroArea[NumMacros] = '{275188, 229324, 82413};

  function automatic int unsigned ceil_div(int unsigned num, int unsigned den);
    return (num + den - 1) / den;
  endfunction

  // Index of the macro for Depth x Width, or -1 for the behavioral model: the shape whose
  // tiles take the least area (the larger macro on a tie).
  function automatic int macro_select();
    int best;
    longint unsigned best_area;
    longint unsigned area;
    best = -1;
    best_area = 0;
    if (Depth * Width <= FlopMaxBits) return -1;
    for (int i = 0; i < NumMacros; i++) begin
      area = longint'(ceil_div(Depth, MacroWords[i]) * ceil_div(Width, MacroBits[i])) *
        MacroArea[i];
      if (best < 0 || area < best_area) begin
        best = i;
        best_area = area;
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
    logic [Width-1:0] rd_data_q;

    always_ff @(posedge clk_i) begin
      if (wr_req_i) begin
        mem[wr_addr_i] <= wr_data_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (rd_req_i) begin
        rd_data_q <= mem[rd_addr_i];
      end
    end

    assign rd_data_o = rd_data_q;
  end

`ifdef IB_ASAP7
  if (MacroSel >= 0) begin : g_macro
    // ---------------------------------------------------------------- tiled macros
    localparam int unsigned TileWords = MacroWords[MacroSel];
    localparam int unsigned TileBits = MacroBits[MacroSel];
    localparam int unsigned DepthTiles = ceil_div(Depth, TileWords);
    localparam int unsigned WidthTiles = ceil_div(Width, TileBits);
    localparam int unsigned PadWidth = WidthTiles * TileBits;
    localparam int unsigned TileAddrWidth = $clog2(TileWords);
    localparam int unsigned SelWidth = (DepthTiles > 1) ? AddrWidth - TileAddrWidth : 1;

    typedef logic [PadWidth-1:0] pad_word_t;

    logic [TileAddrWidth-1:0] rd_tile_addr;
    logic [TileAddrWidth-1:0] wr_tile_addr;
    logic [SelWidth-1:0]      rd_tile_sel;
    logic [SelWidth-1:0]      wr_tile_sel;
    logic [SelWidth-1:0]      rd_tile_sel_q;   // tile of the last read
    pad_word_t                wr_data_pad;     // write data, unused bits 0
    pad_word_t [DepthTiles-1:0] tile_rdata;
    pad_word_t                rd_data_pad;

    if (DepthTiles > 1) begin : g_sel
      assign rd_tile_addr = rd_addr_i[TileAddrWidth-1:0];
      assign wr_tile_addr = wr_addr_i[TileAddrWidth-1:0];
      assign rd_tile_sel = rd_addr_i[AddrWidth-1:TileAddrWidth];
      assign wr_tile_sel = wr_addr_i[AddrWidth-1:TileAddrWidth];
    end else begin : g_no_sel
      assign rd_tile_addr = TileAddrWidth'(rd_addr_i);
      assign wr_tile_addr = TileAddrWidth'(wr_addr_i);
      assign rd_tile_sel = '0;
      assign wr_tile_sel = '0;
    end

    assign wr_data_pad = PadWidth'(wr_data_i);

    for (genvar d = 0; d < DepthTiles; d++) begin : g_row
      logic ren;
      logic wen;
      assign ren = rd_req_i && (rd_tile_sel == SelWidth'(d));
      assign wen = wr_req_i && (wr_tile_sel == SelWidth'(d));
      for (genvar w = 0; w < WidthTiles; w++) begin : g_col
        logic [TileBits-1:0] rdata;
        if (MacroSel == 0) begin : g_128x64
          fakeregfile_128x64 u_macro (
            .rclk     (clk_i),
            .ren_in   (ren),
            .raddr_in (rd_tile_addr),
            .rdata_out(rdata),
            .wclk     (clk_i),
            .wen_in   (wen),
            .waddr_in (wr_tile_addr),
            .wdata_in (wr_data_pad[w*TileBits+:TileBits]),
            .wmask_in ({TileBits{1'b1}})
          );
        end else if (MacroSel == 1) begin : g_64x64
          fakeregfile_64x64 u_macro (
            .rclk     (clk_i),
            .ren_in   (ren),
            .raddr_in (rd_tile_addr),
            .rdata_out(rdata),
            .wclk     (clk_i),
            .wen_in   (wen),
            .waddr_in (wr_tile_addr),
            .wdata_in (wr_data_pad[w*TileBits+:TileBits]),
            .wmask_in ({TileBits{1'b1}})
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
            .rclk     (clk_i),
            .ren_in   (ren),
            .raddr_in (rd_tile_addr),
            .rdata_out(rdata),
            .wclk     (clk_i),
            .wen_in   (wen),
            .waddr_in (wr_tile_addr),
            .wdata_in (wr_data_pad[w*TileBits+:TileBits]),
            .wmask_in ({TileBits{1'b1}})
          );
        end
        assign tile_rdata[d][w*TileBits+:TileBits] = rdata;
      end
    end

    // Read bookkeeping: datapath flops, no reset (rd_data_o is undefined before a read).
    always_ff @(posedge clk_i) begin
      if (rd_req_i) begin
        rd_tile_sel_q <= rd_tile_sel;
      end
    end

    assign rd_data_pad = tile_rdata[rd_tile_sel_q];

    if (HoldData) begin : g_hold
      logic             read_q;    // macro output holds fresh read data
      logic [Width-1:0] hold_q;    // read data kept over idle cycles
      always_ff @(posedge clk_i) begin
        read_q <= rd_req_i;
        if (read_q) begin
          hold_q <= rd_data_o;
        end
      end
      assign rd_data_o = read_q ? rd_data_pad[Width-1:0] : hold_q;
    end else begin : g_no_hold
      assign rd_data_o = rd_data_pad[Width-1:0];
    end

    // Data bits past Width (written as 0) are not read.
    if (PadWidth > Width) begin : g_pad_unused
      logic unused_pad;
      assign unused_pad = ^rd_data_pad[PadWidth-1:Width];
    end
  end
`endif

`ifndef SYNTHESIS
  // verilog_format: off  (keeps the assertions laid out by hand)
  // With HoldData, read data changes only in the cycle after a read.
  if (HoldData) begin : g_hold_chk
    logic read_q_chk;
    always_ff @(posedge clk_i) begin
      read_q_chk <= rd_req_i;
    end
    a_rdata_held : assert property (@(posedge clk_i) ##1 !read_q_chk |-> $stable(rd_data_o));
  end
  a_rd_addr_known : assert property (@(posedge clk_i) rd_req_i |-> !$isunknown(rd_addr_i));
  a_wr_addr_known : assert property (@(posedge clk_i) wr_req_i |-> !$isunknown(wr_addr_i));
  // Addresses name a word of the array (Depth need not be a power of two).
  a_rd_addr_range : assert property (@(posedge clk_i) rd_req_i |-> 32'(rd_addr_i) < Depth);
  a_wr_addr_range : assert property (@(posedge clk_i) wr_req_i |-> 32'(wr_addr_i) < Depth);
  // verilog_format: on
`endif

endmodule
