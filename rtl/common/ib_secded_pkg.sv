// ib_secded_pkg: Hsiao (39,32) SECDED code of the TCMs and D-cache, with the word address and
// an inversion folded into the check bits.
//
// check = D * data ^ A * addr ^ SecdedInvert. D: column j is SecdedDataColumn[j], the
// weight-three vectors of seven bits without 7'h07, 7'h19 and 7'h62 (every row 13 or 14
// ones). A: column k (word-address bit k) is SecdedAddrColumn[k], the nonzero even-weight
// vectors with bit 6 clear, in ascending order; SecdedInvert has even weight and bit 6 set.
// A read at address b of a word written at address a has the syndrome A * (a ^ b): even
// weight, nonzero when a and b differ in one or two bits, so a wrong row or a stuck address
// line decodes as uncorrectable. The all-zero codeword has the syndrome A * a ^ SecdedInvert
// (even, never zero: bit 6), the all-one codeword is flagged by the decoder itself.
// Used by ib_secded_enc and ib_secded_dec; no logic.
package ib_secded_pkg;

  localparam int unsigned SecdedDataBits = 32;
  localparam int unsigned SecdedCheckBits = 7;
  localparam int unsigned SecdedAddrBits = 16;  // word-address bits folded in (256 KiB)

  typedef logic [SecdedCheckBits-1:0] secded_check_t;
  typedef logic [SecdedCheckBits-1:0][SecdedDataBits-1:0] secded_rows_t;
  typedef logic [SecdedCheckBits-1:0][SecdedAddrBits-1:0] secded_addr_rows_t;
  typedef logic [SecdedAddrBits-1:0] secded_addr_t;

  // Data part D of the parity-check matrix, one column (7 check bits) per data bit.
  // verilog_format: off  (eight columns a line)
  localparam secded_check_t SecdedDataColumn[SecdedDataBits] = '{
    7'h0B, 7'h0D, 7'h0E, 7'h13, 7'h15, 7'h16, 7'h1A, 7'h1C,  // data bits  0..7
    7'h23, 7'h25, 7'h26, 7'h29, 7'h2A, 7'h2C, 7'h31, 7'h32,  // data bits  8..15
    7'h34, 7'h38, 7'h43, 7'h45, 7'h46, 7'h49, 7'h4A, 7'h4C,  // data bits 16..23
    7'h51, 7'h52, 7'h54, 7'h58, 7'h61, 7'h64, 7'h68, 7'h70   // data bits 24..31
  };

  // Address part A, one column per word-address bit.
  localparam secded_check_t SecdedAddrColumn[SecdedAddrBits] = '{
    7'h03, 7'h05, 7'h06, 7'h09, 7'h0A, 7'h0C, 7'h0F, 7'h11,  // address bits  0..7
    7'h12, 7'h14, 7'h17, 7'h18, 7'h1B, 7'h1D, 7'h1E, 7'h21   // address bits  8..15
  };
  // verilog_format: on

  // Inverted check bits: even weight, outside the span of A (bit 6).
  localparam secded_check_t SecdedInvert = 7'h41;

  // Rows of D: check bit r is the XOR of the data bits whose column has bit r set.
  function automatic secded_rows_t secded_rows();
    secded_rows_t rows;
    for (int unsigned r = 0; r < SecdedCheckBits; r++) begin
      for (int unsigned j = 0; j < SecdedDataBits; j++) begin
        rows[r][j] = SecdedDataColumn[j][r];
      end
    end
    return rows;
  endfunction

  // Rows of A, likewise.
  function automatic secded_addr_rows_t secded_addr_rows();
    secded_addr_rows_t rows;
    for (int unsigned r = 0; r < SecdedCheckBits; r++) begin
      for (int unsigned k = 0; k < SecdedAddrBits; k++) begin
        rows[r][k] = SecdedAddrColumn[k][r];
      end
    end
    return rows;
  endfunction

  localparam secded_rows_t SecdedRows = secded_rows();
  localparam secded_addr_rows_t SecdedAddrRows = secded_addr_rows();

  // Address part of the check bits: A * addr ^ SecdedInvert (the check bits of a zero word).
  function automatic secded_check_t secded_addr_check(secded_addr_t addr);
    secded_check_t check;
    for (int unsigned r = 0; r < SecdedCheckBits; r++) begin
      check[r] = ^(addr & SecdedAddrRows[r]) ^ SecdedInvert[r];
    end
    return check;
  endfunction

endpackage
