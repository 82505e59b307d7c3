// ib_fifo_formal: proof harness of ib_fifo (SymbiYosys, dv/formal/ib_fifo.sby).
//
// Free inputs drive an ib_fifo of Depth 3 (not a power of two) with 2-bit entries. A
// reference FIFO written from the rules (a shift register and a count; a pop takes the head,
// a push is stored unless it passes an empty fall-through FIFO, a flush empties it and drops
// the push of its cycle) predicts every output. Each property is one clocked expression,
// as the proof front end requires; the cell carries the same properties as concurrent SVA.
// The run starts in reset.
module ib_fifo_formal #(
  parameter int unsigned Depth = 3,
  parameter bit          FallThrough = 1'b0
) (
  input logic       clk_i,
  input logic       rst_ni,
  input logic       flush_i,
  input logic       in_valid_i,
  input logic [1:0] in_data_i,
  input logic       out_ready_i
);
  localparam int unsigned CountWidth = $clog2(Depth + 1);

  typedef logic [1:0] data_t;
  typedef logic [CountWidth-1:0] count_t;

  logic   in_ready;
  logic   out_valid;
  data_t  out_data;
  count_t count;

  ib_fifo #(
    .data_t     (data_t),
    .Depth      (Depth),
    .FallThrough(FallThrough)
  ) u_dut (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (flush_i),
    .in_valid_i (in_valid_i),
    .in_ready_o (in_ready),
    .in_data_i  (in_data_i),
    .out_valid_o(out_valid),
    .out_ready_i(out_ready_i),
    .out_data_o (out_data),
    .count_o    (count)
  );

  // ---------------------------------------------------------------- start in reset
  // verilog_format: off  (keeps the properties laid out by hand)
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  a_start_in_reset : assume property (@(posedge clk_i) !init_q || !rst_ni);
  // verilog_format: on

  // ---------------------------------------------------------------- reference FIFO
  data_t  ref_q[Depth];
  count_t ref_count_q;
  logic   ref_empty;
  logic   ref_pop;
  logic   ref_bypass;
  logic   ref_push;
  logic   exp_in_ready;
  logic   exp_out_valid;
  data_t  exp_out_data;

  assign ref_empty = ref_count_q == '0;
  assign exp_in_ready = ref_count_q < count_t'(Depth);
  assign exp_out_valid = !ref_empty || (FallThrough && in_valid_i);
  assign exp_out_data = ref_empty ? in_data_i : ref_q[0];
  assign ref_pop = !ref_empty && out_ready_i;
  assign ref_bypass = FallThrough && ref_empty && in_valid_i && out_ready_i;
  assign ref_push = in_valid_i && exp_in_ready && !ref_bypass;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_count_q <= '0;
    end else if (flush_i) begin
      ref_count_q <= '0;
    end else begin
      ref_count_q <= ref_count_q + count_t'(ref_push) - count_t'(ref_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < Depth; i++) begin
      // Shift on a pop; the push lands behind the last entry that stays.
      if (ref_pop && i + 1 < Depth) ref_q[i] <= ref_q[i+1];
      if (ref_push && count_t'(i) == ref_count_q - count_t'(ref_pop)) ref_q[i] <= in_data_i;
    end
  end

  // ---------------------------------------------------------------- stall bookkeeping
  logic  stall_q;
  data_t stall_data_q;
  always_ff @(posedge clk_i) begin
    stall_q <= rst_ni && out_valid && !out_ready_i && !flush_i;
    stall_data_q <= out_data;
  end

  // ---------------------------------------------------------------- properties
  // verilog_format: off  (keeps the properties laid out by hand)
  a_count : assert property (@(posedge clk_i) !rst_ni || count == ref_count_q);
  a_count_range : assert property (@(posedge clk_i) !rst_ni || count <= count_t'(Depth));
  a_in_ready : assert property (@(posedge clk_i) !rst_ni || in_ready == exp_in_ready);
  a_out_valid : assert property (@(posedge clk_i) !rst_ni || out_valid == exp_out_valid);
  a_out_data : assert property (@(posedge clk_i) !rst_ni || !out_valid ||
                                out_data == exp_out_data);
  a_out_held : assert property (@(posedge clk_i) !rst_ni || !stall_q ||
                                (out_valid && out_data == stall_data_q));
  // verilog_format: on

  // ---------------------------------------------------------------- the same, as concurrent SVA
  // Run in simulation by dv/formal/tb_formal_sim.sv; the proof reads with -DSYNTHESIS.
`ifndef SYNTHESIS
  // verilog_format: off  (keeps the properties laid out by hand)
  s_count : assert property (@(posedge clk_i) disable iff (!rst_ni) count == ref_count_q);
  s_count_range : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                   count <= count_t'(Depth));
  s_in_ready : assert property (@(posedge clk_i) disable iff (!rst_ni) in_ready == exp_in_ready);
  s_out_valid : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                 out_valid == exp_out_valid);
  s_out_data : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                out_valid |-> out_data == exp_out_data);
  s_out_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                out_valid && !out_ready_i && !flush_i |=>
                                out_valid && $stable(out_data));
  // verilog_format: on
`endif

endmodule
