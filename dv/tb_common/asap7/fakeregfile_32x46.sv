// fakeregfile_32x46: testbench model of the ASAP7 1R1W macro of that name (32 words x 46 bits),
// through tb_asap7_regfile_model. Used only when the RTL is built with `define IB_ASAP7.
module fakeregfile_32x46 (
  input  logic        rclk,
  input  logic        ren_in,
  input  logic [ 4:0] raddr_in,
  output logic [45:0] rdata_out,
  input  logic        wclk,
  input  logic        wen_in,
  input  logic [ 4:0] waddr_in,
  input  logic [45:0] wdata_in,
  input  logic [45:0] wmask_in
);
  tb_asap7_regfile_model #(
    .Words(32),
    .Bits (46)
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
