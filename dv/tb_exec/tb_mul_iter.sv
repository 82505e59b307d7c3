// tb_mul_iter: the iterative-unit test of tb_div on the iterative multiplier ib_mul_iter (the
// configuration field MulImpl = MulImplIterative): results against tb_exec_ref_pkg::ref_mul,
// latencies against the stated 18 cycles (19 for mulh with a negative rs2). Prints
// "PASS mul_iter" or "FAIL mul_iter" last.
module tb_mul_iter;
  tb_div #(
    .MulUnit(1'b1),
    .Name   ("mul_iter")
  ) u_test ();
endmodule
