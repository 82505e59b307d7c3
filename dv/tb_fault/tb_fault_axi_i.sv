// tb_fault_axi_i: tb_fault_axi on an instruction-master timeout unit (read channels only).
module tb_fault_axi_i;
  tb_fault_axi #(
    .HasWrite(1'b0),
    .Name    ("tb_fault_axi_i")
  ) u_tb ();
endmodule
