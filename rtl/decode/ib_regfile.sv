// ib_regfile: integer register file, x1..x31 as 32-bit flops, four read and two write ports.
//
// Reads are combinational; x0 reads zero. Writes take effect at the clock edge; a read in the
// same cycle returns the old value (issue bypasses the writeback write ports itself). When
// both write ports write one register in a cycle the younger (port 1) wins; issue splits such
// pairs, so this only defines the case. The array is datapath: no reset, the write enables
// select the register. Latency: write to read one cycle. No handshake.
module ib_regfile #(
  parameter int unsigned ReadPorts = 4,
  parameter int unsigned WritePorts = 2
) (
  // Clock and reset (the reset only enables the assertions: the array has none)
  input  logic                                clk_i,
  input  logic                                rst_ni,
  // Read ports
  input  logic [ReadPorts-1:0][4:0]           raddr_i,
  output logic [ReadPorts-1:0][31:0]          rdata_o,
  // Write ports, port WritePorts-1 youngest
  input  logic [WritePorts-1:0]               we_i,
  input  logic [WritePorts-1:0][4:0]          waddr_i,
  input  logic [WritePorts-1:0][31:0]         wdata_i
);
  localparam int unsigned NumRegs = 32;

  if (ReadPorts < 1 || WritePorts < 1) begin : g_bad_ports
    $fatal(1, "ib_regfile: ReadPorts and WritePorts must be at least 1");
  end

  // The array of flops (x0 is never written and reads zero). An unpacked array gives each read
  // port a plain 32:1 multiplexer tree per bit in synthesis; its 1,024 bits stay flops.
  logic [31:0] regs_q[NumRegs];

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < int'(WritePorts); p++) begin
      if (we_i[p] && (waddr_i[p] != 5'd0)) begin
        regs_q[waddr_i[p]] <= wdata_i[p];
      end
    end
  end

  for (genvar p = 0; p < ReadPorts; p++) begin : g_read
    assign rdata_o[p] = (raddr_i[p] == 5'd0) ? 32'd0 : regs_q[raddr_i[p]];
  end

`ifndef SYNTHESIS
  // x0 is not a register: the decoder never sets a write enable for it. Checked at the clock
  // edge after reset, so the random state before the first reset is not checked.
  for (genvar p = 0; p < WritePorts; p++) begin : g_x0_assert
    a_no_x0_write :
    assert property (@(posedge clk_i) disable iff (!rst_ni) we_i[p] |-> (waddr_i[p] != 5'd0))
    else $error("ib_regfile: write of x0 on port %0d", p);
  end
`else
  logic unused_rst;
  assign unused_rst = rst_ni;
`endif

endmodule
