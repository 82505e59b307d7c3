// ib_secded_dec: Hsiao (39,32) SECDED decoder and corrector with the word address folded in.
//
// The syndrome is the check bits recomputed from code_i[31:0] and addr_i (ib_secded_enc) XOR
// code_i[38:32]. err_o (any error) is the syndrome's OR, ahead of the correction. Zero: no
// error. Equal to a column of H (ib_secded_pkg): single error in that bit; a data bit is
// flipped back, a check-bit error leaves the data as is; single_err_o is set. Any other
// nonzero syndrome (every double error, a read at a wrong address, the all-zero codeword;
// some triple errors: odd weight outside H) and the all-one codeword set double_err_o, and
// the data is passed uncorrected.
// Latency: combinational: XOR tree, 7-bit compare per data bit, one XOR; err_o after the
// XOR tree and a 7-input OR.
// Handshakes: none.
module ib_secded_dec (
  // ---------------------------------------------------------------- codeword in
  input  logic [38:0] code_i,       // {check bits, data word}
  input  logic [15:0] addr_i,       // word address the word was read at
  // ---------------------------------------------------------------- result
  output logic [31:0] data_o,       // corrected data word
  output logic [6:0]  syndrome_o,   // raw syndrome, for error logging
  output logic        err_o,        // any error (syndrome not zero)
  output logic        single_err_o, // one bit corrected (data or check bit)
  output logic        double_err_o  // uncorrectable error detected
);
  import ib_secded_pkg::*;

  secded_check_t syndrome;
  secded_check_t addr_check;
  logic [SecdedDataBits-1:0] data_flip;
  logic [SecdedCheckBits-1:0] check_hit;
  logic all_ones;     // the all-one codeword is never written (ib_secded_enc)

  assign addr_check = secded_addr_check(addr_i);
  assign all_ones = &code_i;

  always_comb begin
    for (int unsigned r = 0; r < SecdedCheckBits; r++) begin
      syndrome[r] = ^(code_i[SecdedDataBits-1:0] & SecdedRows[r]) ^ addr_check[r] ^
                    code_i[SecdedDataBits+r];
    end
  end

  // A data bit is in error when the syndrome equals its column.
  always_comb begin
    for (int unsigned j = 0; j < SecdedDataBits; j++) begin
      data_flip[j] = (syndrome == SecdedDataColumn[j]) && !all_ones;
    end
  end

  // A check bit is in error when the syndrome is its unit vector.
  always_comb begin
    for (int unsigned r = 0; r < SecdedCheckBits; r++) begin
      check_hit[r] = (syndrome == secded_check_t'(1 << r)) && !all_ones;
    end
  end

  assign data_o = code_i[SecdedDataBits-1:0] ^ data_flip;
  assign syndrome_o = syndrome;
  assign err_o = syndrome != '0;
  assign single_err_o = (|data_flip) || (|check_hit);
  assign double_err_o = err_o && !single_err_o;

`ifndef SYNTHESIS
  // verilog_format: off  (keeps the assertions laid out by hand)
  // At most one bit is corrected, and a correction and a detection never coincide; the
  // all-one codeword has a nonzero syndrome (odd weight), so err_o covers it.
  always_comb begin
    a_flip_onehot : assert ($onehot0({data_flip, check_hit}));
    a_flags_exclusive : assert (!(single_err_o && double_err_o));
    a_no_error_no_flag : assert (err_o == (single_err_o || double_err_o));
    a_ones_detected : assert (!all_ones || double_err_o);
  end
  // verilog_format: on
`endif

endmodule
