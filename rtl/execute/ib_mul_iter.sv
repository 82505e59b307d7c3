// ib_mul_iter: iterative multiplier for mul, mulh, mulhsu and mulhu, two multiplier bits a
// cycle (the configuration field MulImpl = MulImplIterative; the pipelined ib_mul otherwise).
//
// start_i in IDLE latches the operands, extended to 33-bit signed values A and B (the sign bit
// for the signed operands of mulh and mulhsu, zero otherwise). PREP forms 3A; ITER runs 16
// radix-4 steps over B[31:0], each adding 0, A, 2A or 3A to the running upper sum and shifting
// the sum and the multiplier right by two bits (the low product bits enter the multiplier's
// place); FIX subtracts A from the upper sum when B is negative (its bit 32 weighs -2**32);
// DONE holds done_o and result_o (low or high word) until ack_i. kill_i returns to IDLE at
// once from any state. Cycles from the start cycle to the first cycle of done_o: 18, or 19
// with FIX. start_i is allowed only when neither busy_o nor done_o. Each cycle holds one
// carry chain of 36 bits.
// Handshake and status: as ib_div (start, kill, ack; busy_o, done_o).
module ib_mul_iter (
  // Clock and reset
  input  logic                  clk_i,
  input  logic                  rst_ni,
  // Request
  input  logic                  start_i,
  input  ib_if_pkg::ib_mul_op_e op_i,
  input  logic [31:0]           a_i,       // multiplicand (rs1)
  input  logic [31:0]           b_i,       // multiplier (rs2)
  input  logic                  kill_i,    // abandon the operation (flush or interrupt)
  input  logic                  ack_i,     // result taken; leave DONE
  // Status and result
  output logic                  busy_o,
  output logic                  done_o,
  output logic [31:0]           result_o
);
  import ib_if_pkg::*;

  localparam int unsigned Width = 32;
  localparam int unsigned BitsPerIter = 2;  // radix 4
  localparam int unsigned Iters = Width / BitsPerIter;
  localparam int unsigned CountWidth = $clog2(Iters + 1);
  // Upper sum: |sum| < 4|A| after an add, A a 33-bit signed value
  localparam int unsigned SumWidth = Width + 4;
  localparam int unsigned MaxLatency = Iters + 3;

  if (Width != 32 || BitsPerIter != 2) begin : g_bad_width
    $fatal(1, "ib_mul_iter: the step logic is written for Width == 32 and radix 4");
  end

  typedef enum logic [2:0] {
    MUL_IDLE,
    MUL_PREP,    // 3A
    MUL_ITER,    // two multiplier bits a cycle
    MUL_FIX,     // negative B: subtract A from the upper sum
    MUL_DONE     // result valid until ack_i
  } mul_state_e;

  mul_state_e                  state_q;
  mul_state_e                  state_d;
  logic [CountWidth-1:0]       iter_cnt_q;
  logic [CountWidth-1:0]       iter_cnt_d;
  logic                        high_q;       // the result is the high word
  logic                        b_neg_q;      // B is negative (mulh with rs2 < 0)
  logic signed [SumWidth-1:0]  a_q;          // A, sign-extended
  logic signed [SumWidth-1:0]  a3_q;         // 3A
  logic signed [SumWidth-1:0]  sum_q;        // upper sum
  logic [Width-1:0]            low_q;        // multiplier bits still to use, product bits below

  // ---------------------------------------------------------------------------------------------
  // Start: operand extension
  // ---------------------------------------------------------------------------------------------
  logic a_signed;
  logic b_signed;
  logic accept;

  assign a_signed = (op_i == MUL_MULH) || (op_i == MUL_MULHSU);
  assign b_signed = (op_i == MUL_MULH);
  assign accept = start_i && (state_q == MUL_IDLE) && !kill_i;

  // ---------------------------------------------------------------------------------------------
  // ITER: sum + digit * A, then {sum, low} shifted right by two (arithmetic)
  // ---------------------------------------------------------------------------------------------
  logic signed [SumWidth-1:0] step_addend;
  logic signed [SumWidth-1:0] step_sum;

  always_comb begin
    unique case (low_q[BitsPerIter-1:0])
      2'd1: step_addend = a_q;
      2'd2: step_addend = a_q <<< 1;
      2'd3: step_addend = a3_q;
      default: step_addend = '0;
    endcase
  end

  assign step_sum = sum_q + step_addend;

  // ---------------------------------------------------------------------------------------------
  // State and iteration count
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    state_d = state_q;
    iter_cnt_d = iter_cnt_q;
    unique case (state_q)
      MUL_IDLE: begin
        if (start_i) begin
          state_d = MUL_PREP;
        end
      end
      MUL_PREP: begin
        iter_cnt_d = CountWidth'(Iters);
        state_d = MUL_ITER;
      end
      MUL_ITER: begin
        iter_cnt_d = iter_cnt_q - CountWidth'(1);
        if (iter_cnt_q == CountWidth'(1)) begin
          state_d = b_neg_q ? MUL_FIX : MUL_DONE;
        end
      end
      MUL_FIX: state_d = MUL_DONE;
      MUL_DONE: begin
        if (ack_i) begin
          state_d = MUL_IDLE;
        end
      end
      default: state_d = MUL_IDLE;
    endcase
    if (kill_i) begin
      state_d = MUL_IDLE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= MUL_IDLE;
      iter_cnt_q <= '0;
      high_q <= 1'b0;
      b_neg_q <= 1'b0;
    end else begin
      state_q <= state_d;
      iter_cnt_q <= iter_cnt_d;
      if (accept) begin
        high_q <= (op_i != MUL_MUL);
        b_neg_q <= b_signed && b_i[Width-1];
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Datapath registers (enabled per state, no reset)
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (accept) begin
      a_q <= SumWidth'($signed({a_signed && a_i[Width-1], a_i}));
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == MUL_PREP) begin
      a3_q <= a_q + (a_q <<< 1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      sum_q <= '0;
      low_q <= b_i;
    end else if (state_q == MUL_ITER) begin
      sum_q <= step_sum >>> BitsPerIter;
      low_q <= {step_sum[BitsPerIter-1:0], low_q[Width-1:BitsPerIter]};
    end else if (state_q == MUL_FIX) begin
      sum_q <= sum_q - a_q;
    end
  end

  assign busy_o = (state_q != MUL_IDLE) && (state_q != MUL_DONE);
  assign done_o = (state_q == MUL_DONE);
  assign result_o = high_q ? sum_q[Width-1:0] : low_q;

  // Only the low word of the upper sum is a product bit the ISA returns.
  logic unused_sum_top;
  assign unused_sum_top = ^sum_q[SumWidth-1:Width];

`ifndef SYNTHESIS
  ib_iter_unit_sva #(
    .MaxLatency(MaxLatency),
    .Unit      ("ib_mul_iter")
  ) u_sva (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .start_i (start_i),
    .kill_i  (kill_i),
    .ack_i   (ack_i),
    .busy_i  (busy_o),
    .done_i  (done_o),
    .result_i(result_o)
  );
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == MUL_ITER) |-> (iter_cnt_q != '0) && (iter_cnt_q <= CountWidth'(Iters)))
  else $error("ib_mul_iter: iteration count out of range");
`endif

endmodule
