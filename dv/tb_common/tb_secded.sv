// tb_secded: self-checking test of ib_secded_enc, ib_secded_dec and ib_parity.
//
// The testbench builds its own parity-check matrix from the code's definition in doc/tcm.rst
// (data: the weight-3 vectors of seven bits in ascending order without 7'h07, 7'h19 and
// 7'h62, then the unit vectors of the check bits; word address: the nonzero even-weight
// vectors with bit 6 clear in ascending order; the inversion 7'h41) and checks: the
// encoder's check bits against it; the Hsiao properties of the encoder's columns (odd
// weight, all distinct); and, for a few hundred random and corner data words at random word
// addresses, the decoder on the clean codeword, on all 39 single-bit flips (corrected,
// single_err_o, syndrome = column) and on all 741 double-bit flips (double_err_o, data passed
// uncorrected), on a read at an address one or two bits away (double_err_o), and the
// all-zero and all-one codewords (double_err_o; never encoded). ib_parity is checked against
// a bit count.
// Prints PASS tb_secded or FAIL tb_secded as its last line.
module tb_secded;
  import "DPI-C" function void exit(int code);  // non-zero exit status of a failing run

  localparam int unsigned RandomWords = 300;
  localparam int unsigned CodeBits = 39;

  localparam int unsigned AddrBits = 16;
  localparam logic [6:0] Invert = 7'h41;

  logic [31:0] enc_data;
  logic [15:0] enc_addr;
  logic [38:0] enc_code;
  logic [38:0] dec_code;
  logic [15:0] dec_addr;
  logic [31:0] dec_data;
  logic [6:0]  dec_syndrome;
  logic        dec_err;
  logic        dec_single;
  logic        dec_double;
  logic [31:0] par_data;
  logic        par_even32;
  logic        par_odd32;
  logic        par_odd7;
  logic        par_even1;

  ib_secded_enc u_enc (
    .data_i(enc_data),
    .addr_i(enc_addr),
    .code_o(enc_code)
  );

  ib_secded_dec u_dec (
    .code_i      (dec_code),
    .addr_i      (dec_addr),
    .data_o      (dec_data),
    .syndrome_o  (dec_syndrome),
    .err_o       (dec_err),
    .single_err_o(dec_single),
    .double_err_o(dec_double)
  );

  ib_parity #(
    .Width(32),
    .Odd  (1'b0)
  ) u_par_even32 (
    .data_i(par_data),
    .parity_o(par_even32)
  );
  ib_parity #(
    .Width(32),
    .Odd  (1'b1)
  ) u_par_odd32 (
    .data_i(par_data),
    .parity_o(par_odd32)
  );
  ib_parity #(
    .Width(7),
    .Odd  (1'b1)
  ) u_par_odd7 (
    .data_i(par_data[6:0]),
    .parity_o(par_odd7)
  );
  ib_parity #(
    .Width(1),
    .Odd  (1'b0)
  ) u_par_even1 (
    .data_i(par_data[0]),
    .parity_o(par_even1)
  );

  int unsigned errors;
  logic [6:0]  h_col[CodeBits];   // testbench copy of H, built from the code's definition
  logic [6:0]  a_col[AddrBits];   // and of the address columns

  task automatic error(string what);
    errors++;
    if (errors <= 20) $display("[%0t] tb_secded: %s", $time, what);
  endtask

  function automatic logic [6:0] addr_check(logic [15:0] addr);
    logic [6:0] check = Invert;
    for (int k = 0; k < AddrBits; k++) if (addr[k]) check ^= a_col[k];
    return check;
  endfunction

  function automatic logic [6:0] expected_check(logic [31:0] data, logic [15:0] addr);
    logic [6:0] check = addr_check(addr);
    for (int j = 0; j < 32; j++) if (data[j]) check ^= h_col[j];
    return check;
  endfunction

  task automatic build_h();
    int unsigned n = 0;
    for (int v = 0; v < 128; v++) begin
      if ($countones(v) == 3 && v != 'h07 && v != 'h19 && v != 'h62) begin
        h_col[n] = 7'(v);
        n++;
      end
    end
    if (n != 32) error($sformatf("testbench H has %0d data columns", n));
    for (int r = 0; r < 7; r++) h_col[32+r] = 7'(1 << r);
    n = 0;
    for (int v = 1; v < 64 && n < AddrBits; v++) begin
      if ($countones(v) % 2 == 0) begin
        a_col[n] = 7'(v);
        n++;
      end
    end
  endtask

  task automatic check_structure();
    logic [6:0] col[32];
    logic [6:0] zero_check;
    enc_data = '0;
    enc_addr = '0;
    #1;
    zero_check = enc_code[38:32];
    if (zero_check != Invert) error($sformatf("check bits of zero are %h", zero_check));
    for (int k = 0; k < AddrBits; k++) begin
      enc_addr = 16'(1) << k;
      #1;
      if ((enc_code[38:32] ^ zero_check) != a_col[k]) begin
        error($sformatf(
              "address column %0d is %h, expected %h", k, enc_code[38:32] ^ zero_check, a_col[k]));
      end
    end
    enc_addr = '0;
    for (int j = 0; j < 32; j++) begin
      enc_data = 32'(1) << j;
      #1;
      col[j] = enc_code[38:32] ^ zero_check;
      if (col[j] != h_col[j])
        error($sformatf("column %0d is %h, expected %h", j, col[j], h_col[j]));
      if ($countones(col[j]) % 2 != 1 || $countones(col[j]) < 3) begin
        error($sformatf("column %0d = %h is not of odd weight >= 3", j, col[j]));
      end
      for (int k = 0; k < j; k++) begin
        if (col[k] == col[j]) error($sformatf("columns %0d and %0d are equal", k, j));
      end
    end
  endtask

  task automatic check_word(logic [31:0] data, logic [15:0] addr);
    logic [38:0] code;
    logic [38:0] bad;
    enc_data = data;
    enc_addr = addr;
    dec_addr = addr;
    #1;
    code = enc_code;
    if (code !== {expected_check(data, addr), data}) begin
      error($sformatf(
            "encode %h at %h: %h, expected %h", data, addr, code, {expected_check(data, addr), data}
            ));
    end
    if (code == '0 || code == '1) error($sformatf("encode %h at %h: %h", data, addr, code));
    // Clean codeword.
    dec_code = code;
    #1;
    if (dec_data !== data || dec_single || dec_double || dec_err || dec_syndrome != '0) begin
      error($sformatf(
            "clean %h: data %h single %b double %b syndrome %h",
            code,
            dec_data,
            dec_single,
            dec_double,
            dec_syndrome
            ));
    end
    // Every single-bit flip is corrected and reported with the syndrome of its column.
    // The all-one codeword is flagged uncorrectable even when one flip away from a codeword.
    for (int p = 0; p < CodeBits; p++) begin
      bad = code ^ (39'(1) << p);
      dec_code = bad;
      #1;
      if (bad == '1) begin
        if (!dec_double || dec_single || !dec_err) error($sformatf("all-one flip %0d", p));
      end else if (dec_data !== data || !dec_single || dec_double || !dec_err ||
                   dec_syndrome != h_col[p]) begin
        error($sformatf(
              "flip %0d of %h: data %h single %b double %b syndrome %h",
              p,
              code,
              dec_data,
              dec_single,
              dec_double,
              dec_syndrome
              ));
      end
    end
    // Every double-bit flip is detected and not "corrected".
    for (int p = 0; p < CodeBits; p++) begin
      for (int q = p + 1; q < CodeBits; q++) begin
        bad = code ^ (39'(1) << p) ^ (39'(1) << q);
        dec_code = bad;
        #1;
        if (!dec_double || dec_single || !dec_err || dec_data !== bad[31:0] ||
            dec_syndrome != (h_col[p] ^ h_col[q])) begin
          error($sformatf(
                "flips %0d,%0d of %h: data %h single %b double %b syndrome %h",
                p,
                q,
                code,
                dec_data,
                dec_single,
                dec_double,
                dec_syndrome
                ));
        end
      end
    end
  endtask

  // A read at an address one or two bits away from the word's (a wrong row, a stuck address
  // line) is uncorrectable, with the syndrome of the address difference.
  task automatic check_wrong_addr(logic [31:0] data, logic [15:0] addr);
    logic [15:0] other;
    logic [6:0]  want;
    enc_data = data;
    enc_addr = addr;
    #1;
    dec_code = enc_code;
    for (int k = 0; k < AddrBits; k++) begin
      for (int m = k; m < AddrBits; m++) begin
        other = addr ^ (16'(1) << k) ^ ((m != k) ? (16'(1) << m) : 16'h0);
        dec_addr = other;
        want = addr_check(addr) ^ addr_check(other);
        #1;
        if (!dec_double || dec_single || !dec_err || dec_data !== data || dec_syndrome != want)
        begin
          error($sformatf(
                "word %h of %h read at %h: single %b double %b syndrome %h",
                data,
                addr,
                other,
                dec_single,
                dec_double,
                dec_syndrome
                ));
        end
      end
    end
  endtask

  // The all-zero and the all-one stored codeword are uncorrectable at every address.
  task automatic check_invalid_words();
    for (int a = 0; a < 65536; a += 7) begin
      dec_addr = 16'(a);
      dec_code = '0;
      #1;
      if (!dec_double || dec_single || !dec_err) error($sformatf("all-zero word at %h", a));
      dec_code = '1;
      #1;
      if (!dec_double || dec_single || !dec_err) error($sformatf("all-one word at %h", a));
    end
  endtask

  task automatic check_parity(logic [31:0] data);
    par_data = data;
    #1;
    if (par_even32 !== 1'($countones(data) % 2)) error($sformatf("even parity of %h", data));
    if (par_odd32 !== !1'($countones(data) % 2)) error($sformatf("odd parity of %h", data));
    if (par_odd7 !== !1'($countones(data[6:0]) % 2)) error($sformatf("odd7 parity of %h", data));
    if (par_even1 !== data[0]) error($sformatf("1-bit parity of %h", data));
  endtask

  initial begin
    automatic
    logic [31:0]
    corner[6] = '{32'h0, 32'hFFFF_FFFF, 32'hAAAA_AAAA, 32'h5555_5555, 32'h8000_0001, 32'h0001_0000};
    errors = 0;
    enc_data = '0;
    enc_addr = '0;
    dec_code = '0;
    dec_addr = '0;
    par_data = '0;
    build_h();
    check_structure();
    foreach (corner[i]) begin
      check_word(corner[i], 16'h0000);
      check_word(corner[i], 16'hFFFF);
      check_word(corner[i], 16'($urandom));
      check_wrong_addr(corner[i], 16'($urandom));
    end
    for (int i = 0; i < RandomWords; i++) check_word($urandom, 16'($urandom));
    for (int i = 0; i < 8; i++) check_wrong_addr($urandom, 16'($urandom));
    check_invalid_words();
    for (int i = 0; i < 1000; i++) check_parity($urandom);
    if (errors == 0) begin
      $display("PASS tb_secded");
      $finish;
    end else begin
      $display("FAIL tb_secded (%0d errors)", errors);
      exit(1);
    end
  end

endmodule
