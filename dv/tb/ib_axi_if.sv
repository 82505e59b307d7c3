// ib_axi_if: an AXI4 port between the DUT and a test bench agent: every channel, 64-bit data,
// 4-bit IDs; a 32-bit configuration uses the low lanes. The same interface serves the test
// bench as master (the DUT's slave port: the agent drives AW, W, AR, BREADY and RREADY) and as
// slave (a memory model behind one of the DUT's masters: the agent drives AWREADY, WREADY, B,
// ARREADY and R); the DUT drives the other signals. mon_cb samples every signal just before
// the clock edge; the agent, woken by mon_cb, drives its signals with nonblocking assignments
// just after the edge, so every handshake is seen at the edge where it takes place. (Clocking
// outputs would make the DUT's continuous assignments to the same signals illegal.)
interface ib_axi_if #(
  parameter int unsigned DataW = 64,
  parameter int unsigned IdW = 4
) (
  input logic clk_i,
  input logic rst_ni
);
  localparam int unsigned StrbW = DataW / 8;

  // Write address
  logic [IdW-1:0]   awid;
  logic [31:0]      awaddr;
  logic [7:0]       awlen;
  logic [2:0]       awsize;
  logic [1:0]       awburst;
  logic             awlock;
  logic [3:0]       awcache;
  logic [2:0]       awprot;
  logic [3:0]       awqos;
  logic             awvalid;
  logic             awready;
  // Write data
  logic [DataW-1:0] wdata;
  logic [StrbW-1:0] wstrb;
  logic             wlast;
  logic             wvalid;
  logic             wready;
  // Write response
  logic [IdW-1:0]   bid;
  logic [1:0]       bresp;
  logic             bvalid;
  logic             bready;
  // Read address
  logic [IdW-1:0]   arid;
  logic [31:0]      araddr;
  logic [7:0]       arlen;
  logic [2:0]       arsize;
  logic [1:0]       arburst;
  logic             arlock;
  logic [3:0]       arcache;
  logic [2:0]       arprot;
  logic [3:0]       arqos;
  logic             arvalid;
  logic             arready;
  // Read data
  logic [IdW-1:0]   rid;
  logic [DataW-1:0] rdata;
  logic [1:0]       rresp;
  logic             rlast;
  logic             rvalid;
  logic             rready;

  clocking mon_cb @(posedge clk_i);
    default input #1step;
    input rst_ni;
    input awid, awaddr, awlen, awsize, awburst, awvalid, awready;
    input awlock, awcache, awprot, awqos;
    input wdata, wstrb, wlast, wvalid, wready;
    input bid, bresp, bvalid, bready;
    input arid, araddr, arlen, arsize, arburst, arvalid, arready;
    input arlock, arcache, arprot, arqos;
    input rid, rdata, rresp, rlast, rvalid, rready;
  endclocking

endinterface
