// tb_asap7_regfile_model: simulation model of an ASAP7 1R1W fakeregfile macro (Words x Bits).
//
// Written from the macros' Liberty pins (rclk, ren_in, raddr_in, rdata_out, wclk, wen_in,
// waddr_in, wdata_in, wmask_in), as the platform's own Verilog of them is not a usable model.
// Write port: on a rising wclk with wen_in, the bits of wdata_in selected by wmask_in are
// stored. Read port: on a rising rclk with ren_in, rdata_out takes the word at raddr_in
// before a same-edge write; without ren_in it becomes unknown (random under Verilator), so a
// wrapper that relies on it fails its test.
module tb_asap7_regfile_model #(
  parameter int unsigned Words = 128,
  parameter int unsigned Bits  = 64
) (
  input  logic                     rclk,
  input  logic                     ren_in,
  input  logic [$clog2(Words)-1:0] raddr_in,
  output logic [         Bits-1:0] rdata_out,
  input  logic                     wclk,
  input  logic                     wen_in,
  input  logic [$clog2(Words)-1:0] waddr_in,
  input  logic [         Bits-1:0] wdata_in,
  input  logic [         Bits-1:0] wmask_in
);
  logic [Bits-1:0] mem[Words];

  always_ff @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

  always_ff @(posedge rclk) begin
    if (ren_in) rdata_out <= mem[raddr_in];
    else rdata_out <= 'x;
  end

endmodule
