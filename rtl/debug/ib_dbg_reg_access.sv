// ib_dbg_reg_access: abstract register access of the debug module into the register file and
// the CSR file while the core is halted.
//
// A request (req_valid_i, one cycle) is registered; in the next cycle it drives register-file
// read port 0 or the CSR read port (active_o selects them) and registers the read data and the
// error; in the cycle after that it answers (rsp_valid_o) and, for a write without error,
// drives register-file write port 0 or the CSR write port. The pipeline is empty while halted,
// so these ports are free. err: not halted, a CSR that does not exist, or a read-only CSR
// written (the CSR unit's check of a CSR instruction in M-mode). x0 is not written.
// Latency: answer two cycles after the request. Handshakes: one request at a time.
module ib_dbg_reg_access #(
  parameter type reg_req_t = ib_if_pkg::ib_dbg_reg_req_t,
  parameter type reg_rsp_t = ib_if_pkg::ib_dbg_reg_rsp_t
) (
  // Clock and reset (core domain)
  input  logic        clk_i,
  input  logic        rst_ni,
  // Debug-mode state
  input  logic        halted_i,
  // Request and response
  input  logic        req_valid_i,
  input  reg_req_t    req_i,
  output logic        rsp_valid_o,
  output reg_rsp_t    rsp_o,
  // Port selection: drive the register-file and CSR ports below
  output logic        active_o,
  // Register file read port 0 and write port 0
  output logic [4:0]  rf_raddr_o,
  input  logic [31:0] rf_rdata_i,
  output logic        rf_we_o,
  output logic [4:0]  rf_waddr_o,
  output logic [31:0] rf_wdata_o,
  // CSR read and write ports
  output logic [11:0] csr_raddr_o,
  output logic        csr_rwrite_o,
  input  logic [31:0] csr_rdata_i,
  input  logic        csr_rillegal_i,
  output logic        csr_we_o,
  output logic [11:0] csr_waddr_o,
  output logic [31:0] csr_wdata_o
);
  localparam int unsigned GprAddrBits = 5;

  logic     read_q;       // cycle of the register read
  logic     answer_q;     // cycle of the answer and of the write
  logic     write_q;      // write in the answer cycle
  reg_req_t req_q;
  reg_rsp_t rsp_q;

  logic     err;
  logic     write_ok;

  assign err = !halted_i || (req_q.is_csr && csr_rillegal_i);
  assign write_ok = req_q.we && !err;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
      answer_q <= 1'b0;
      write_q <= 1'b0;
    end else begin
      read_q <= req_valid_i;
      answer_q <= read_q;
      write_q <= read_q && write_ok;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_valid_i) begin
      req_q <= req_i;
    end
    if (read_q) begin
      rsp_q.err <= err;
      rsp_q.rdata <= req_q.is_csr ? csr_rdata_i : rf_rdata_i;
    end
  end

  assign active_o = read_q || answer_q;
  assign rf_raddr_o = req_q.addr[GprAddrBits-1:0];
  assign rf_we_o = write_q && !req_q.is_csr && (req_q.addr[GprAddrBits-1:0] != '0);
  assign rf_waddr_o = req_q.addr[GprAddrBits-1:0];
  assign rf_wdata_o = req_q.wdata;
  assign csr_raddr_o = req_q.addr;
  assign csr_rwrite_o = req_q.we;
  assign csr_we_o = write_q && req_q.is_csr;
  assign csr_waddr_o = req_q.addr;
  assign csr_wdata_o = req_q.wdata;
  assign rsp_valid_o = answer_q;
  assign rsp_o = rsp_q;

`ifndef SYNTHESIS
  a_one_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_i |-> !read_q && !answer_q)
  else $error("ib_dbg_reg_access: request while one is in flight");
  a_write_halted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (rf_we_o || csr_we_o) |-> halted_i)
  else $error("ib_dbg_reg_access: register write while not halted");
`endif

endmodule
