// fakeram7_256x34: testbench model of the ASAP7 macro of that name (256 words x 34 bits),
// through tb_asap7_sram_model. Used only when the RTL is built with `define IB_ASAP7.
module fakeram7_256x34 (
  input  logic        clk,
  input  logic        ce_in,
  input  logic        we_in,
  input  logic [ 7:0] addr_in,
  input  logic [33:0] wd_in,
  output logic [33:0] rd_out
);
  tb_asap7_sram_model #(
    .Words(256),
    .Bits (34)
  ) u_model (
    .clk    (clk),
    .ce_in  (ce_in),
    .we_in  (we_in),
    .addr_in(addr_in),
    .wd_in  (wd_in),
    .rd_out (rd_out)
  );
endmodule
