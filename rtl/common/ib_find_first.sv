// ib_find_first: index of the lowest set bit of a vector.
//
// found_o is high when any bit of bits_i is set; idx_o is then the index of the lowest set
// bit (all ones when no bit is set). The vector is split into two halves, each searched by
// this module again, down to pairs of bits: the lower half's answer wins when it found a bit,
// else the upper half's with the top index bit set. The depth is log2(Width) levels of one
// OR gate and one multiplexer each, so a 256-bit vector takes eight levels and no carry chain.
// Latency: combinational. Handshakes: none.
module ib_find_first #(
  parameter int unsigned  Width = 8,
  localparam int unsigned IdxBits = $clog2(Width)
) (
  // ---------------------------------------------------------------- vector and answer
  input  logic [Width-1:0]   bits_i,   // the bits to search
  output logic               found_o,  // a bit of bits_i is set
  output logic [IdxBits-1:0] idx_o     // index of the lowest set bit
);
  if (Width < 2) begin : g_bad_width
    $fatal(1, "ib_find_first: Width must be at least 2, is %0d", Width);
  end
  if ((1 << IdxBits) != Width) begin : g_bad_pow2
    $fatal(1, "ib_find_first: Width must be a power of two, is %0d", Width);
  end

  if (Width == 2) begin : g_pair
    assign found_o = bits_i[0] || bits_i[1];
    assign idx_o = !bits_i[0];
  end else begin : g_split
    localparam int unsigned Half = Width / 2;

    logic               found_lo;
    logic               found_hi;
    logic [IdxBits-2:0] idx_lo;
    logic [IdxBits-2:0] idx_hi;

    ib_find_first #(
      .Width(Half)
    ) u_lo (
      .bits_i (bits_i[Half-1:0]),
      .found_o(found_lo),
      .idx_o  (idx_lo)
    );

    ib_find_first #(
      .Width(Half)
    ) u_hi (
      .bits_i (bits_i[Width-1:Half]),
      .found_o(found_hi),
      .idx_o  (idx_hi)
    );

    assign found_o = found_lo || found_hi;
    assign idx_o = found_lo ? {1'b0, idx_lo} : {1'b1, idx_hi};
  end

`ifndef SYNTHESIS
  // Combinational: immediate assertions on the settled answer.
  logic [Width-1:0] below_idx;  // the bits below idx_o
  always_comb begin
    below_idx = (Width'(1) << idx_o) - Width'(1);
    a_found_any : assert (found_o == (|bits_i));
    if (found_o) begin
      a_idx_set : assert (bits_i[idx_o]);
      a_idx_lowest : assert (!(|(bits_i & below_idx)));
    end else begin
      a_idx_none : assert (idx_o == '1);
    end
  end
`endif

endmodule
