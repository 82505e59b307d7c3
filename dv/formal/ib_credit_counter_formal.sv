// ib_credit_counter_formal: proof harness of ib_credit_counter (SymbiYosys,
// dv/formal/ib_credit_counter.sby).
//
// Free take and give drive an ib_credit_counter of MaxCredits = 5 (not a power of two). With
// no restriction on the inputs the count stays within 0..MaxCredits and available_o is set
// exactly when a credit is left. While every take so far found a credit and every give
// returned one that was out (a sticky flag), credits_o equals MaxCredits minus a reference
// count of credits out. Each property is one clocked expression, as the proof front end
// requires; the cell carries the same properties as concurrent SVA.
module ib_credit_counter_formal #(
  parameter int unsigned MaxCredits = 5
) (
  input logic clk_i,
  input logic rst_ni,
  input logic take_i,
  input logic give_i
);
  localparam int unsigned CountWidth = $clog2(MaxCredits + 1);

  typedef logic [CountWidth-1:0] count_t;

  count_t credits;
  logic   available;

  ib_credit_counter #(
    .MaxCredits(MaxCredits)
  ) u_dut (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .take_i     (take_i),
    .give_i     (give_i),
    .credits_o  (credits),
    .available_o(available)
  );

  // ---------------------------------------------------------------- start in reset
  // verilog_format: off  (keeps the properties laid out by hand)
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  a_start_in_reset : assume property (@(posedge clk_i) !init_q || !rst_ni);
  // verilog_format: on

  // ---------------------------------------------------------------- reference
  count_t out_q;        // credits handed out and not returned
  logic   legal_q;      // every take and give so far was legal
  logic   take_legal;
  logic   give_legal;

  assign take_legal = !take_i || out_q != count_t'(MaxCredits);
  assign give_legal = !give_i || out_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q <= '0;
      legal_q <= 1'b1;
    end else begin
      out_q <= out_q + count_t'(take_i) - count_t'(give_i);
      legal_q <= legal_q && take_legal && give_legal;
    end
  end

  // ---------------------------------------------------------------- properties
  // verilog_format: off  (keeps the properties laid out by hand)
  a_credits_range : assert property (@(posedge clk_i) !rst_ni ||
                                     credits <= count_t'(MaxCredits));
  a_available : assert property (@(posedge clk_i) !rst_ni || available == (credits != '0));
  a_credits_model : assert property (@(posedge clk_i) !rst_ni || !legal_q ||
                                     credits == count_t'(MaxCredits) - out_q);
  // verilog_format: on

  // ---------------------------------------------------------------- the same, as concurrent SVA
  // Run in simulation by dv/formal/tb_formal_sim.sv; the proof reads with -DSYNTHESIS.
`ifndef SYNTHESIS
  // verilog_format: off  (keeps the properties laid out by hand)
  s_credits_range : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                     credits <= count_t'(MaxCredits));
  s_available : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                 available == (credits != '0));
  s_credits_model : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                     legal_q |-> credits == count_t'(MaxCredits) - out_q);
  // verilog_format: on
`endif

endmodule
