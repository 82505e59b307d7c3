// ib_arb_rr_formal: proof harness of ib_arb_rr (SymbiYosys, dv/formal/ib_arb_rr.sby).
//
// Free requests and advance drive an ib_arb_rr of N requesters (16, as the fault collector's
// event queue instantiates it, 8, and the small widths 4 and 3). A reference from the rules keeps the
// index granted last with advance (N - 1 after reset) and expects the grant to go to the
// first requester after it in cyclic order. Also proved: one-hot grant, grant only to a
// requester, a grant whenever anything is requested, and fairness (a waiting requester sees
// fewer than N advances granted to others). Each property is one clocked expression, as the
// proof front end requires; the cell carries the same properties as concurrent SVA. The
// cover statements (the cover task of the .sby) show a requester waiting through N - 1 grants
// to others, a grant to every requester and a wrap from the last requester to the first, so
// that no proof holds only for want of a reachable state.
module ib_arb_rr_formal #(
  parameter int unsigned N = 4
) (
  input logic         clk_i,
  input logic         rst_ni,
  input logic [N-1:0] req_i,
  input logic         advance_i
);
  localparam int unsigned IdxWidth = $clog2(N);
  localparam int unsigned LostWidth = $clog2(N + 1);

  typedef logic [N-1:0] vec_t;
  typedef logic [IdxWidth-1:0] idx_t;
  typedef logic [LostWidth-1:0] lost_t;

  vec_t gnt;

  ib_arb_rr #(
    .N(N)
  ) u_dut (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (req_i),
    .gnt_o    (gnt),
    .advance_i(advance_i)
  );

  // ---------------------------------------------------------------- start in reset
  // verilog_format: off  (keeps the properties laid out by hand)
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  a_start_in_reset : assume property (@(posedge clk_i) !init_q || !rst_ni);
  // verilog_format: on

  // ---------------------------------------------------------------- reference
  idx_t last_q;
  vec_t exp_gnt;
  idx_t exp_idx;

  always_comb begin
    exp_gnt = '0;
    exp_idx = last_q;
    for (int k = N; k >= 1; k--) begin
      // Scanning from the farthest to the nearest leaves the nearest requester.
      automatic int unsigned idx = (int'(last_q) + k) % N;
      if (req_i[idx]) begin
        exp_gnt = vec_t'(1) << idx;
        exp_idx = idx_t'(idx);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= idx_t'(N - 1);
    end else if (advance_i && req_i != '0) begin
      last_q <= exp_idx;
    end
  end

  // Advances granted to others while requester i waits.
  lost_t lost_q[N];
  for (genvar i = 0; i < N; i++) begin : g_lost
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lost_q[i] <= '0;
      end else if (!req_i[i] || gnt[i]) begin
        lost_q[i] <= '0;
      end else if (advance_i && lost_q[i] != lost_t'(N)) begin
        lost_q[i] <= lost_q[i] + lost_t'(1);
      end
    end
  end

  for (genvar i = 0; i < N; i++) begin : g_fair
    // verilog_format: off  (keeps the properties laid out by hand)
    a_fair : assert property (@(posedge clk_i) !rst_ni || lost_q[i] < lost_t'(N));
    // verilog_format: on
  end

  // ---------------------------------------------------------------- properties
  // verilog_format: off  (keeps the properties laid out by hand)
  a_gnt_model : assert property (@(posedge clk_i) !rst_ni || gnt == exp_gnt);
  a_gnt_onehot : assert property (@(posedge clk_i) !rst_ni || (gnt & (gnt - vec_t'(1))) == '0);
  a_gnt_requested : assert property (@(posedge clk_i) !rst_ni || (gnt & ~req_i) == '0);
  a_gnt_work_conserving : assert property (@(posedge clk_i) !rst_ni || req_i == '0 ||
                                           gnt != '0);
  // verilog_format: on

  // ---------------------------------------------------------------- covers
  logic last_gnt_top_q;  // the last advance granted requester N - 1

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_gnt_top_q <= 1'b0;
    end else if (advance_i && req_i != '0) begin
      last_gnt_top_q <= gnt[N-1];
    end
  end

  for (genvar i = 0; i < N; i++) begin : g_cover
    // verilog_format: off  (keeps the properties laid out by hand)
    c_wait_longest : cover property (@(posedge clk_i) rst_ni && lost_q[i] == lost_t'(N - 1) &&
                                     req_i[i] && gnt[i] && advance_i);
    // verilog_format: on
  end
  // verilog_format: off  (keeps the properties laid out by hand)
  c_wrap : cover property (@(posedge clk_i) rst_ni && last_gnt_top_q && gnt[0] && req_i[N-1]);
  // verilog_format: on

  // ---------------------------------------------------------------- the same, as concurrent SVA
  // Run in simulation by dv/formal/tb_formal_sim.sv; the proof reads with -DSYNTHESIS.
`ifndef SYNTHESIS
  for (genvar i = 0; i < N; i++) begin : g_fair_sva
    // verilog_format: off  (keeps the properties laid out by hand)
    s_fair : assert property (@(posedge clk_i) disable iff (!rst_ni)
                              req_i[i] && !gnt[i] |-> lost_q[i] < lost_t'(N));
    // verilog_format: on
  end
  // verilog_format: off  (keeps the properties laid out by hand)
  s_gnt_model : assert property (@(posedge clk_i) disable iff (!rst_ni) gnt == exp_gnt);
  s_gnt_onehot : assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt));
  s_gnt_requested : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                     gnt != '0 |-> (gnt & ~req_i) == '0);
  s_gnt_work_conserving : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                           req_i != '0 |-> gnt != '0);
  // verilog_format: on
`endif

endmodule
