// ib_secded_enc: Hsiao (39,32) SECDED encoder with the word address folded in.
//
// code_o[31:0] is the data word unchanged, code_o[38:32] the seven check bits: per row of the
// parity-check matrix in ib_secded_pkg, the XOR of the data bits, of the address bits and of
// the inversion bit. A memory without addresses (the D-cache's words) gives addr_i = 0.
// Latency: combinational, one XOR tree of at most 14 data and 8 address inputs per check bit;
// the address part can be formed from the address alone, ahead of the data.
// Handshakes: none.
module ib_secded_enc (
  // ---------------------------------------------------------------- data in, codeword out
  input  logic [31:0] data_i,   // data word to protect
  input  logic [15:0] addr_i,   // word address of the word (ib_secded_pkg::SecdedAddrBits)
  output logic [38:0] code_o    // {check bits, data word}
);
  import ib_secded_pkg::*;

  secded_check_t check;
  secded_check_t addr_check;

  assign addr_check = secded_addr_check(addr_i);

  always_comb begin
    for (int unsigned r = 0; r < SecdedCheckBits; r++) begin
      check[r] = ^(data_i & SecdedRows[r]) ^ addr_check[r];
    end
  end

  assign code_o = {check, data_i};

`ifndef SYNTHESIS
  // verilog_format: off  (keeps the assertions laid out by hand)
  // The data field of the codeword is the data word itself (systematic code); the encoder
  // never gives the all-zero or the all-one codeword.
  always_comb begin
    a_systematic : assert (code_o[31:0] == data_i);
    a_not_zero : assert (code_o != '0);
    a_not_ones : assert (code_o != '1);
  end
  // verilog_format: on
`endif

endmodule
