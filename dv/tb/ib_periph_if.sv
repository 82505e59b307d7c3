// ib_periph_if: the 32-bit peripheral port. The DUT holds a request (rd or wr) until the
// peripheral model answers ready in a later cycle (ready high at reset: single cycle); read data
// and err are valid with ready. cb samples the request just before the edge and drives the
// answer after it.
interface ib_periph_if (
  input logic clk_i,
  input logic rst_ni
);
  logic        rd;
  logic        wr;
  logic [31:0] addr;
  logic [3:0]  be;
  logic [31:0] wdata;
  logic [31:0] rdata;
  logic        ready = 1'b1;
  logic        err = 1'b0;

  clocking cb @(posedge clk_i);
    default input #1step output #0;
    input rst_ni;
    input rd, wr, addr, be, wdata;
    output rdata, ready, err;
  endclocking
endinterface
