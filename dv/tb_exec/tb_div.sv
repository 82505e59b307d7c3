// tb_div: self-checking test of the iterative units of execute: the divider ib_div and, with
// MulUnit = 1 (run as tb_mul_iter), the iterative multiplier ib_mul_iter; both have the same
// start, kill and ack handshake.
//
// Every operation on every pair of corner operands, then random operands (uniform, small,
// single-bit, masks) with random hold-off before ack_i, ack_i pulses while busy (ignored),
// kills at random points of the operation (busy and done), start in the same cycle as kill,
// and a reset during an operation. Each result is compared with the reference model and each
// latency with the stated one (tb_exec_ref_pkg::ref_div_cycles, ref_mul_iter_cycles). For the
// divider it prints the measured average latency of uniform random operands and of random
// dividends over small divisors. Prints "PASS <Name>" or "FAIL <Name>" last. BitsPerIter selects
// the divider's radix (2: radix 4, the default; 1: radix 2, run as tb_div_r2).
module tb_div #(
  parameter int unsigned BitsPerIter = 2,
  parameter bit          MulUnit = 1'b0,
  parameter string       Name = "div"
);
  import ib_if_pkg::*;
  import tb_exec_ref_pkg::*;

  localparam int unsigned RandomOps = 30000;
  localparam int unsigned TimeoutCycles = 64;
  localparam int unsigned MaxReports = 10;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        start = 1'b0;
  logic [1:0]  op = '0;          // ib_div_op_e or ib_mul_op_e
  logic [31:0] a = '0;
  logic [31:0] b = '0;
  logic        kill = 1'b0;
  logic        ack = 1'b0;
  logic        busy;
  logic        done;
  logic [31:0] result;

  if (MulUnit) begin : g_mul
    ib_mul_iter u_dut (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .start_i (start),
      .op_i    (ib_mul_op_e'(op)),
      .a_i     (a),
      .b_i     (b),
      .kill_i  (kill),
      .ack_i   (ack),
      .busy_o  (busy),
      .done_o  (done),
      .result_o(result)
    );
  end else begin : g_div
    ib_div #(
      .BitsPerIter(BitsPerIter)
    ) u_dut (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .start_i (start),
      .op_i    (ib_div_op_e'(op)),
      .a_i     (a),
      .b_i     (b),
      .kill_i  (kill),
      .ack_i   (ack),
      .busy_o  (busy),
      .done_o  (done),
      .result_o(result)
    );
  end

  always #5 clk = ~clk;

  int unsigned errors = 0;
  int unsigned completed = 0;
  int unsigned killed = 0;
  longint unsigned class_cycles[3] = '{0, 0, 0};   // per operand class, 0 unused
  int unsigned class_ops[3] = '{0, 0, 0};
  int unsigned max_cycles = 0;

  function automatic void error(string msg);
    errors++;
    if (errors <= MaxReports) $display("ERROR %s: %s at %0t", Name, msg, $time);
  endfunction

  task automatic tick();
    @(posedge clk);
    #1;
  endtask

  function automatic string op_name(logic [1:0] o);
    ib_mul_op_e m;
    ib_div_op_e d;
    m = ib_mul_op_e'(o);
    d = ib_div_op_e'(o);
    return MulUnit ? m.name() : d.name();
  endfunction

  // One operation. kill_at > 0 kills it in that cycle after the start (0: no kill).
  task automatic run_op(logic [1:0] d_op, logic [31:0] d_a, logic [31:0] d_b, int kill_at,
                        bit ack_noise, int unsigned operand_class);
    logic [31:0] expected;
    int unsigned exp_cycles;
    int unsigned n;
    int unsigned hold;
    logic [31:0] held;
    if (MulUnit) begin
      expected = ref_mul(ib_mul_op_e'(d_op), d_a, d_b);
      exp_cycles = ref_mul_iter_cycles(ib_mul_op_e'(d_op), d_b);
    end else begin
      expected = ref_div(ib_div_op_e'(d_op), d_a, d_b);
      exp_cycles = ref_div_cycles(ib_div_op_e'(d_op), d_a, d_b, BitsPerIter);
    end
    if (busy || done) error("not idle before start");
    start = 1'b1;
    op = d_op;
    a = d_a;
    b = d_b;
    tick();
    start = 1'b0;
    a = $urandom();   // operands need not stay
    b = $urandom();
    n = 1;
    while (!done) begin
      if (kill_at > 0 && n == kill_at) begin
        kill = 1'b1;
        tick();
        kill = 1'b0;
        ack = 1'b0;
        if (busy || done) error("not idle after kill");
        killed++;
        return;
      end
      if (!busy) error("neither busy nor done during an operation");
      if (n > TimeoutCycles) begin
        error($sformatf("%s %08h, %08h never finished", op_name(d_op), d_a, d_b));
        return;
      end
      ack = ack_noise && ($urandom_range(0, 3) == 0);
      tick();
      ack = 1'b0;
      n++;
    end
    if (result !== expected) begin
      error($sformatf(
            "%s %08h, %08h: got %08h expected %08h", op_name(d_op), d_a, d_b, result, expected));
    end
    if (n != exp_cycles) begin
      error($sformatf(
            "%s %08h, %08h: %0d cycles, stated %0d", op_name(d_op), d_a, d_b, n, exp_cycles));
    end
    if (n > max_cycles) max_cycles = n;
    if (operand_class != 0) begin
      class_cycles[operand_class] += n;
      class_ops[operand_class]++;
    end
    // Hold off the ack: done and the result stay
    hold = $urandom_range(0, 3);
    held = result;
    for (int unsigned h = 0; h < hold; h++) begin
      tick();
      if (!done || result !== held) error("done or result changed before ack");
    end
    if (kill_at < 0) begin
      // kill in DONE
      kill = 1'b1;
      tick();
      kill = 1'b0;
      if (busy || done) error("not idle after kill in done");
      killed++;
      return;
    end
    ack = 1'b1;
    tick();
    ack = 1'b0;
    if (busy || done) error("not idle after ack");
    completed++;
  endtask

  initial begin
    logic [1:0] r_op;
    int kill_at;
    logic [31:0] r_a;
    logic [31:0] r_b;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    tick();
    for (int unsigned o = 0; o < 4; o++) begin
      for (int unsigned i = 0; i < NumCorners; i++) begin
        for (int unsigned j = 0; j < NumCorners; j++) begin
          run_op(2'(o), Corners[i], Corners[j], 0, 1'b0, 0);
        end
      end
    end
    for (int unsigned n = 0; n < RandomOps; n++) begin
      r_op = 2'($urandom_range(0, 3));
      kill_at = 0;
      if ($urandom_range(0, 9) == 0) kill_at = $urandom_range(1, 12);
      if ($urandom_range(0, 19) == 0) kill_at = -1;
      if (n % 3 == 0) begin
        r_a = $urandom();
        r_b = $urandom();
        run_op(r_op, r_a, r_b, kill_at, 1'b1, kill_at == 0 ? 1 : 0);
      end else if (n % 3 == 1) begin
        r_a = $urandom();
        r_b = $urandom_range(1, 255);
        run_op(r_op, r_a, r_b, kill_at, 1'b1, kill_at == 0 ? 2 : 0);
      end else begin
        run_op(r_op, rand_operand(), rand_operand(), kill_at, 1'b1, 0);
      end
      // idle gaps, and now and then a start killed in its own cycle
      if ($urandom_range(0, 3) == 0) tick();
      if ($urandom_range(0, 49) == 0) begin
        start = 1'b1;
        kill = 1'b1;
        tick();
        start = 1'b0;
        kill = 1'b0;
        if (busy || done) error("start with kill left the unit busy");
      end
    end
    // Reset during an operation
    start = 1'b1;
    op = MulUnit ? 2'(MUL_MULH) : 2'(DIV_DIVU);
    a = 32'hFFFF_FFFF;
    b = 32'd3;
    tick();
    start = 1'b0;
    repeat (4) tick();
    rst_n = 1'b0;
    tick();
    rst_n = 1'b1;
    if (busy || done) error("not idle after reset");
    run_op(MulUnit ? 2'(MUL_MULHSU) : 2'(DIV_REM), 32'hFFFF_FFF9, 32'hFFFF_FFFE, 0, 1'b0, 0);
    if (!MulUnit) begin
      $display("div_avg_cycles_uniform: %0.2f over %0d random 32-bit operand pairs",
               real'(class_cycles[1]) / real'(class_ops[1]), class_ops[1]);
      $display("div_avg_cycles_small_divisor: %0.2f over %0d random dividends, divisors 1..255",
               real'(class_cycles[2]) / real'(class_ops[2]), class_ops[2]);
    end
    $display("%s_max_cycles: %0d (stated bound %0d)", Name, max_cycles,
             MulUnit ? 19 : (BitsPerIter == 2 ? 20 : 36));
    $display("%s: %0d completed, %0d killed, %0d errors", Name, completed, killed, errors);
    if (errors == 0 && completed > 20000) $display("PASS %s", Name);
    else $display("FAIL %s", Name);
    $finish;
  end
endmodule
