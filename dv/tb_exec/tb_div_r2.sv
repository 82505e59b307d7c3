// tb_div_r2: the divider test of tb_div on the radix-2 divider (ib_div with BitsPerIter = 1,
// the configuration field DivImpl = DivImplRadix2). Prints "PASS div_r2" or "FAIL div_r2" last.
module tb_div_r2;
  tb_div #(
    .BitsPerIter(1),
    .Name       ("div_r2")
  ) u_test ();
endmodule
