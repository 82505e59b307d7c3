// tb_formal_sim: the proof harnesses of dv/formal run in Verilator with random inputs.
//
// Instantiates every configuration that the .sby files prove (ib_fifo_formal with and without
// fall-through, ib_arb_rr_formal with N = 4 and 3, ib_credit_counter_formal with 5 and 4
// credits) and drives their free inputs with $urandom draws after each rising edge, with a
// reset now and then. The harnesses' properties run as concurrent SVA (their `ifndef SYNTHESIS
// part), beside the cells' own; a failed assertion stops the run with an error. The credit
// counters' take and give follow the credits out, as the cells' own assertions require.
// Prints PASS tb_formal_sim after Cycles cycles.
module tb_formal_sim #(
  parameter int unsigned Cycles = 200000
);
  logic       clk;
  logic       rst_n;
  logic [1:0] fifo_flush;
  logic [1:0] fifo_valid;
  logic [3:0] fifo_data;
  logic [1:0] fifo_ready;
  logic [3:0] arb4_req;
  logic [2:0] arb3_req;
  logic [1:0] arb_advance;
  logic [1:0] credit_take;
  logic [1:0] credit_give;
  int         out5;
  int         out4;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  ib_fifo_formal #(
    .FallThrough(1'b0)
  ) u_fifo (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .flush_i    (fifo_flush[0]),
    .in_valid_i (fifo_valid[0]),
    .in_data_i  (fifo_data[1:0]),
    .out_ready_i(fifo_ready[0])
  );

  ib_fifo_formal #(
    .FallThrough(1'b1)
  ) u_fifo_ft (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .flush_i    (fifo_flush[1]),
    .in_valid_i (fifo_valid[1]),
    .in_data_i  (fifo_data[3:2]),
    .out_ready_i(fifo_ready[1])
  );

  ib_arb_rr_formal #(
    .N(4)
  ) u_arb4 (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .req_i    (arb4_req),
    .advance_i(arb_advance[0])
  );

  ib_arb_rr_formal #(
    .N(3)
  ) u_arb3 (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .req_i    (arb3_req),
    .advance_i(arb_advance[1])
  );

  ib_credit_counter_formal #(
    .MaxCredits(5)
  ) u_credit5 (
    .clk_i (clk),
    .rst_ni(rst_n),
    .take_i(credit_take[0]),
    .give_i(credit_give[0])
  );

  ib_credit_counter_formal #(
    .MaxCredits(4)
  ) u_credit4 (
    .clk_i (clk),
    .rst_ni(rst_n),
    .take_i(credit_take[1]),
    .give_i(credit_give[1])
  );

  // One draw of a credit counter's inputs, legal against the credits out (the cell's own
  // assertions stop a run on a take without a credit or a give at the maximum).
  function automatic logic [1:0] credit_draw(int out, int max);
    logic take;
    logic give;
    take = $urandom_range(0, 1) == 1 && out < max;
    give = $urandom_range(0, 1) == 1 && out > 0;
    return {give, take};
  endfunction

  task automatic draw();
    logic [1:0] tg5;
    logic [1:0] tg4;
    fifo_flush = {$urandom_range(0, 31) == 0, $urandom_range(0, 31) == 0};
    fifo_valid = 2'($urandom);
    fifo_data = 4'($urandom);
    fifo_ready = 2'($urandom);
    arb4_req = 4'($urandom);
    arb3_req = 3'($urandom);
    arb_advance = 2'($urandom);
    tg5 = credit_draw(out5, 5);
    tg4 = credit_draw(out4, 4);
    credit_take = {tg4[0], tg5[0]};
    credit_give = {tg4[1], tg5[1]};
    out5 += int'(tg5[0]) - int'(tg5[1]);
    out4 += int'(tg4[0]) - int'(tg4[1]);
  endtask

  initial begin
    rst_n = 1'b0;
    out5 = 0;
    out4 = 0;
    draw();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int unsigned c = 0; c < Cycles; c++) begin
      @(posedge clk);
      #0.5;
      if ($urandom_range(0, 1023) == 0) begin
        rst_n = 1'b0;
        out5 = 0;
        out4 = 0;
        @(posedge clk);
        #0.5;
        rst_n = 1'b1;
      end
      draw();
    end
    $display("PASS tb_formal_sim");
    $finish;
  end
endmodule
