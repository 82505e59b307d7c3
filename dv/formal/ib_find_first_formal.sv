// ib_find_first_formal: proof harness of ib_find_first (SymbiYosys, dv/formal/ib_find_first.sby).
//
// A free vector drives an ib_find_first of Width bits (256 and 64, the set counts of the ftl
// and channel caches' walk records, and 2). Proved for every vector: found_o is the OR of the
// vector; when found, the bit at idx_o is set and no bit below it is set; idx_o equals the
// lowest set bit of a reference scan written from that rule. The cell is combinational; the
// clock only samples the properties, which are one clocked expression each, as the proof front
// end requires. The cover statements (the cover task of the .sby) reach an empty vector, the
// top bit alone, bit 0 with every other bit set, and a lowest set bit in the upper half below
// a set top bit, so that no proof holds only for want of a reachable input.
module ib_find_first_formal #(
  parameter int unsigned Width = 4
) (
  input logic             clk_i,
  input logic [Width-1:0] vec_i
);
  localparam int unsigned IdxWidth = $clog2(Width);

  typedef logic [Width-1:0] vec_t;
  typedef logic [IdxWidth-1:0] idx_t;

  logic found;
  idx_t idx;

  ib_find_first #(
    .Width(Width)
  ) u_dut (
    .bits_i (vec_i),
    .found_o(found),
    .idx_o  (idx)
  );

  // ---------------------------------------------------------------- reference
  // Bits below idx, and the lowest set bit by a scan from the top down (the last hit is the
  // lowest).
  vec_t below_idx;
  idx_t exp_idx;

  assign below_idx = (vec_t'(1) << idx) - vec_t'(1);

  always_comb begin
    exp_idx = '0;
    for (int k = Width - 1; k >= 0; k--) begin
      if (vec_i[k]) begin
        exp_idx = idx_t'(k);
      end
    end
  end

  // ---------------------------------------------------------------- properties
  // verilog_format: off  (keeps the properties laid out by hand)
  a_found : assert property (@(posedge clk_i) found == (vec_i != '0));
  a_idx_set : assert property (@(posedge clk_i) !found || vec_i[idx]);
  a_idx_lowest : assert property (@(posedge clk_i) !found || (vec_i & below_idx) == '0);
  a_idx_model : assert property (@(posedge clk_i) !found || idx == exp_idx);
  // verilog_format: on

  // ---------------------------------------------------------------- covers
  // verilog_format: off  (keeps the properties laid out by hand)
  c_empty : cover property (@(posedge clk_i) !found && vec_i == '0);
  c_top_only : cover property (@(posedge clk_i) found && vec_i == (vec_t'(1) << (Width - 1)) &&
                               idx == idx_t'(Width - 1));
  c_bottom_all : cover property (@(posedge clk_i) found && vec_i == '1 && idx == '0);
  c_upper_half : cover property (@(posedge clk_i) found && vec_i[Width-1] &&
                                 idx == idx_t'(Width / 2) && vec_i[Width/2-1:0] == '0);
  // verilog_format: on

  // ---------------------------------------------------------------- the same, as concurrent SVA
  // Run in simulation by dv/formal/tb_formal_sim.sv; the proof reads with -DSYNTHESIS.
`ifndef SYNTHESIS
  // verilog_format: off  (keeps the properties laid out by hand)
  s_found : assert property (@(posedge clk_i) (vec_i != '0) |-> found);
  s_not_found : assert property (@(posedge clk_i) (vec_i == '0) |-> !found);
  s_idx_set : assert property (@(posedge clk_i) found |-> vec_i[idx]);
  s_idx_lowest : assert property (@(posedge clk_i) found |-> (vec_i & below_idx) == '0);
  s_idx_model : assert property (@(posedge clk_i) found |-> idx == exp_idx);
  // verilog_format: on
`endif

endmodule
