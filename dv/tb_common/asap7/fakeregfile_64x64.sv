// fakeregfile_64x64: testbench model of the ASAP7 1R1W macro of that name (64 words x 64 bits),
// through tb_asap7_regfile_model. Used only when the RTL is built with `define IB_ASAP7.
module fakeregfile_64x64 (
  input  logic        rclk,
  input  logic        ren_in,
  input  logic [ 5:0] raddr_in,
  output logic [63:0] rdata_out,
  input  logic        wclk,
  input  logic        wen_in,
  input  logic [ 5:0] waddr_in,
  input  logic [63:0] wdata_in,
  input  logic [63:0] wmask_in
);
  tb_asap7_regfile_model #(
    .Words(64),
    .Bits (64)
  ) u_model (
    .rclk     (rclk),
    .ren_in   (ren_in),
    .raddr_in (raddr_in),
    .rdata_out(rdata_out),
    .wclk     (wclk),
    .wen_in   (wen_in),
    .waddr_in (waddr_in),
    .wdata_in (wdata_in),
    .wmask_in (wmask_in)
  );
endmodule
