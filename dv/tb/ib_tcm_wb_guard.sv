// ib_tcm_wb_guard: test-bench checker bound into every TCM bank (ib_tcm_bank): a correction
// write-back must never bring back a word older than a write to the same row. It follows the
// bank's RAM port and its correction register: from the cycle a plain read's single error
// loads the register (wb_fill, row row_o), every other write to that row is remembered (its
// codeword); a write-back (wb_drain_i) to the row after such a write must write that newest
// codeword (or not happen). Latency: none (checked in the write-back's cycle); no handshake.
module ib_tcm_wb_guard #(
  parameter int unsigned RowBits = 11,
  parameter int unsigned CodeBits = 39
) (
  // ---------------------------------------------------------------- clock and reset
  input logic                clk_i,
  input logic                rst_ni,
  // ---------------------------------------------------------------- the bank's RAM port
  input logic                ram_req,
  input logic                ram_we,
  input logic [RowBits-1:0]  ram_addr,
  input logic [CodeBits-1:0] ram_wcode,
  // ---------------------------------------------------------------- correction register
  input logic                wb_fill,     // a corrected word is loaded for write-back
  input logic [RowBits-1:0]  row_o,       // row decoded in this cycle (the one loaded)
  input logic                wb_drain_i   // the correction is written back in this cycle
);
  logic                pend_q;      // a correction of row pend_row_q is held
  logic [RowBits-1:0]  pend_row_q;
  logic                over_q;      // the row was written since the correction was loaded
  logic [CodeBits-1:0] over_code_q; // the newest codeword written to it
  logic                req_write;   // a write of a request (not the write-back) this cycle

  assign req_write = ram_req && ram_we && !wb_drain_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q <= 1'b0;
      pend_row_q <= '0;
      over_q <= 1'b0;
      over_code_q <= '0;
    end else if (wb_fill) begin
      pend_q <= 1'b1;
      pend_row_q <= row_o;
      over_q <= req_write && ram_addr == row_o;
      over_code_q <= ram_wcode;
    end else if (pend_q && req_write && ram_addr == pend_row_q) begin
      over_q <= 1'b1;
      over_code_q <= ram_wcode;
    end else if (pend_q && wb_drain_i && ram_addr == pend_row_q) begin
      pend_q <= 1'b0;
      over_q <= 1'b0;
    end
  end

`ifndef SYNTHESIS
  // The write-back of a correction after a newer write must not restore the older word.
  a_no_stale_writeback :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (wb_drain_i && ram_req && ram_we && pend_q && over_q && ram_addr == pend_row_q) |->
      (ram_wcode == over_code_q))
  else $error("ib_tcm_wb_guard: row %0d: a correction written back over a newer write", ram_addr);
`endif
endmodule

bind ib_tcm_bank ib_tcm_wb_guard #(
  .RowBits (RowBits),
  .CodeBits(CodeBits)
) u_wb_guard (
  .clk_i     (clk_i),
  .rst_ni    (rst_ni),
  .ram_req   (ram_req),
  .ram_we    (ram_we),
  .ram_addr  (ram_addr),
  .ram_wcode (ram_wcode),
  .wb_fill   (wb_fill),
  .row_o     (row_o),
  .wb_drain_i(wb_drain_i)
);
