// ib_ctrl_if: resets, fetch enable, boot address and hart ID of the DUT, driven directly by the
// test: the resets asynchronously, at any time; fetch enable 100 ps after a core clock edge.
// cb gives the test its core clock edges.
interface ib_ctrl_if (
  input logic clk_i
);
  logic        rst_n;
  logic        por_rst_n;
  logic        dbg_rst_n;
  logic        wdt_rst_n;
  logic        fetch_enable;
  logic [31:0] boot_addr;
  logic [31:0] hart_id;
  logic        jtag_sel;      // the debug port is driven by the JTAG DTM (dv/debug), not the agent
  logic        dbg_disable;   // ib_top's debug-disable input
  logic        dbg_auth;      // ib_top's authentication input

  initial begin
    jtag_sel = 1'b0;
    dbg_disable = 1'b0;
    dbg_auth = 1'b1;
  end

  clocking cb @(posedge clk_i);
    default input #1step output #100;
    input rst_n;
    input por_rst_n;
  endclocking
endinterface
