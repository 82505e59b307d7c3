// ib_tcm_init: hardware initializer of one TCM.
//
// From reset it walks the rows 0..Rows-1, one a cycle; every bank (ib_tcm_bank) writes the
// codeword of zero at its word address of that row in parallel, so every word holds a valid
// codeword before any requester reaches the TCM. done_o rises after the last row, Rows cycles after reset, and stays high.
// Latency: Rows cycles. Handshakes: none (requests wait while busy_o).
module ib_tcm_init #(
  parameter int unsigned  Rows = 2048,
  localparam int unsigned RowBits = $clog2(Rows)
) (
  // ---------------------------------------------------------------- clock and reset
  input  logic               clk_i,   // core clock
  input  logic               rst_ni,  // asynchronous reset, active low
  // ---------------------------------------------------------------- initialization
  output logic               busy_o,  // write row_o of every bank this cycle
  output logic [RowBits-1:0] row_o,   // row written
  output logic               done_o   // every row written
);
  typedef logic [RowBits-1:0] row_t;

  localparam row_t LastRow = row_t'(Rows - 1);

  if (Rows < 2) begin : g_bad_rows
    $fatal(1, "ib_tcm_init: Rows must be at least 2, is %0d", Rows);
  end

  logic busy_q;
  row_t row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b1;
      row_q <= '0;
    end else if (busy_q) begin
      busy_q <= row_q != LastRow;
      row_q <= row_q + row_t'(1);
    end
  end

  assign busy_o = busy_q;
  assign row_o = row_q;
  assign done_o = !busy_q;

`ifndef SYNTHESIS
  // Once done, the initializer stays done until the next reset.
  a_done_stays :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |=> done_o);
`endif

endmodule
