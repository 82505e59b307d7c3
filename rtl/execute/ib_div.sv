// ib_div: early-out iterative divider for div, divu, rem and remu, BitsPerIter quotient bits a
// cycle (2: radix 4; 1: radix 2, the configuration field DivImpl = DivImplRadix2).
//
// start_i in IDLE latches the operands; division by zero (quotient all ones, remainder the
// dividend) and signed overflow (-2**31 / -1: quotient -2**31, remainder 0) finish there.
// Otherwise: ABS takes the magnitudes of signed operands (skipped when neither is negative);
// NORM counts the leading zeros of both magnitudes and pre-shifts the dividend past the
// quotient bits that must be zero; ITER runs restoring steps (radix 4: three parallel trial
// subtractions of B, 2B, 3B, 3B formed in NORM; radix 2: one of B); FIX negates a result whose
// sign differs;
// DONE holds done_o and result_o until ack_i. kill_i returns to IDLE at once from any state.
// Cycles from the start cycle to the first cycle of done_o:
//   1                     for division by zero and signed overflow, else
//   2 + N + I + F, where  N = 1 if a signed operation has a negative operand,
//                         I = ceil((clz(|b|) - clz(|a|) + 1) / BitsPerIter) if
//                             clz(|b|) >= clz(|a|), else 0,
//                         F = 1 if the result is negated (rem: a < 0; div: sign(a) != sign(b)).
// At most 20 (signed), 19 (unsigned) in radix 4; 36, 34 in radix 2. start_i is allowed only
// when neither busy_o nor done_o.
// Each cycle holds at most one 32-bit carry chain (ABS negation, 3B in NORM, the trial
// subtractions in ITER, the FIX negation).
module ib_div #(
  parameter int unsigned BitsPerIter = 2  // quotient bits a cycle: 2 (radix 4) or 1 (radix 2)
) (
  // Clock and reset
  input  logic                  clk_i,
  input  logic                  rst_ni,
  // Request
  input  logic                  start_i,
  input  ib_if_pkg::ib_div_op_e op_i,
  input  logic [31:0]           a_i,       // dividend (rs1)
  input  logic [31:0]           b_i,       // divisor (rs2)
  input  logic                  kill_i,    // abandon the operation (flush or interrupt)
  input  logic                  ack_i,     // result taken; leave DONE
  // Status and result
  output logic                  busy_o,
  output logic                  done_o,
  output logic [31:0]           result_o
);
  import ib_if_pkg::*;

  localparam int unsigned Width = 32;
  localparam int unsigned ClzWidth = $clog2(Width) + 1;  // 0..32
  localparam int unsigned ShiftWidth = $clog2(Width) + 1;  // pre-shift 0..32
  localparam int unsigned MaxIters = Width / BitsPerIter;
  localparam int unsigned CountWidth = $clog2(MaxIters + 1);
  localparam int unsigned TrialWidth = Width + BitsPerIter + 1;  // shifted remainder + sign
  localparam int unsigned MaxLatency = 4 + MaxIters;

  if (Width != 32 || !(BitsPerIter inside {1, 2})) begin : g_bad_width
    $fatal(1, "ib_div: the step logic is written for Width == 32 and radix 4 or 2");
  end

  typedef enum logic [2:0] {
    DIV_IDLE,
    DIV_ABS,     // magnitudes of negative signed operands
    DIV_NORM,    // leading-zero counts, pre-shift, 3B
    DIV_ITER,    // two quotient bits a cycle
    DIV_FIX,     // negate the result
    DIV_DONE     // result valid until ack_i
  } div_state_e;

  div_state_e            state_q;
  div_state_e            state_d;
  logic [CountWidth-1:0] iter_cnt_q;
  logic [CountWidth-1:0] iter_cnt_d;
  ib_div_op_e            op_q;
  logic                  negate_q;      // the result's sign must be corrected in FIX
  logic                  dividend_neg_q;
  logic                  divisor_neg_q;
  logic [Width-1:0]      dividend_q;    // operand, then its magnitude
  logic [Width-1:0]      divisor_q;     // operand, then its magnitude (B)
  logic [Width-1:0]      rem_q;         // partial remainder, then the remainder
  logic [Width-1:0]      quo_q;         // dividend bits still to shift in above quotient bits

  // ---------------------------------------------------------------------------------------------
  // Start: operation decode and the special cases
  // ---------------------------------------------------------------------------------------------
  logic start_signed;
  logic start_rem;
  logic start_div_zero;
  logic start_overflow;
  logic start_special;
  logic start_a_neg;
  logic start_b_neg;
  logic start_negate;
  logic accept;

  assign start_signed = (op_i == DIV_DIV) || (op_i == DIV_REM);
  assign start_rem = (op_i == DIV_REM) || (op_i == DIV_REMU);
  assign start_div_zero = (b_i == '0);
  assign start_overflow = start_signed && (a_i == {1'b1, {(Width - 1) {1'b0}}}) &&
                          (b_i == '1);
  assign start_special = start_div_zero || start_overflow;
  assign start_a_neg = start_signed && a_i[Width-1];
  assign start_b_neg = start_signed && b_i[Width-1];
  assign start_negate = start_rem ? start_a_neg : (start_a_neg ^ start_b_neg);
  assign accept = start_i && (state_q == DIV_IDLE) && !kill_i;

  // ---------------------------------------------------------------------------------------------
  // ABS: magnitudes
  // ---------------------------------------------------------------------------------------------
  logic [Width-1:0] dividend_abs;
  logic [Width-1:0] divisor_abs;

  assign dividend_abs = dividend_neg_q ? (~dividend_q + Width'(1)) : dividend_q;
  assign divisor_abs = divisor_neg_q ? (~divisor_q + Width'(1)) : divisor_q;

  // ---------------------------------------------------------------------------------------------
  // NORM: leading zeros, iteration count and pre-shift. The first clz(|a|) steps shift in zero
  // dividend bits and the next 31 - clz(|b|) leave a partial remainder below 2**(31-clz(|b|)),
  // which is at most B: all of those quotient bits are zero. The remaining
  // n = clz(|b|) - clz(|a|) + 1 steps run BitsPerIter at a time, so the pre-shift is
  // 32 - BitsPerIter * ceil(n / BitsPerIter).
  // ---------------------------------------------------------------------------------------------
  logic [ClzWidth-1:0]   dividend_clz;
  logic [ClzWidth-1:0]   divisor_clz;
  logic signed [ClzWidth:0] clz_diff;
  logic [CountWidth-1:0] norm_iters;
  logic [ShiftWidth-1:0] norm_shift;
  logic [2*Width-1:0]    norm_shifted;

  ib_alu_clz #(
    .Width(Width)
  ) u_dividend_clz (
    .value_i(dividend_q),
    .clz_o  (dividend_clz)
  );

  ib_alu_clz #(
    .Width(Width)
  ) u_divisor_clz (
    .value_i(divisor_q),
    .clz_o  (divisor_clz)
  );

  always_comb begin
    clz_diff = $signed({1'b0, divisor_clz}) - $signed({1'b0, dividend_clz});
    if (clz_diff < 0) begin
      norm_iters = '0;  // |a| < |b|: quotient 0, remainder |a|
    end else if (BitsPerIter == 2) begin
      norm_iters = CountWidth'((clz_diff + (ClzWidth + 1)'(2)) >>> 1);
    end else begin
      norm_iters = CountWidth'(clz_diff + (ClzWidth + 1)'(1));
    end
    norm_shift = ShiftWidth'(Width) - ShiftWidth'(norm_iters * BitsPerIter);
    norm_shifted = {{Width{1'b0}}, dividend_q} << norm_shift;
  end

  // ---------------------------------------------------------------------------------------------
  // ITER: restoring step on the shifted-in partial remainder R' = 2**BitsPerIter * R + the next
  // dividend bits. R < B on entry, so R' < 2**BitsPerIter * B and the largest digit q with
  // R' - qB >= 0 is the quotient digit: radix 4 tries 3B, 2B and B in parallel, radix 2 B.
  // ---------------------------------------------------------------------------------------------
  logic [TrialWidth-1:0]  trial_rem;
  logic [TrialWidth-1:0]  trial_1b;
  logic [BitsPerIter-1:0] step_digit;
  logic [Width-1:0]       step_rem;

  assign trial_rem = {1'b0, rem_q, quo_q[Width-1-:BitsPerIter]};
  assign trial_1b = trial_rem - TrialWidth'(divisor_q);

  if (BitsPerIter == 2) begin : g_radix4
    logic [Width+1:0]      divisor3_q;    // 3B
    logic [TrialWidth-1:0] trial_2b;
    logic [TrialWidth-1:0] trial_3b;

    assign trial_2b = trial_rem - TrialWidth'({divisor_q, 1'b0});
    assign trial_3b = trial_rem - TrialWidth'(divisor3_q);

    always_comb begin
      if (!trial_3b[TrialWidth-1]) begin
        step_digit = 2'd3;
        step_rem = trial_3b[Width-1:0];
      end else if (!trial_2b[TrialWidth-1]) begin
        step_digit = 2'd2;
        step_rem = trial_2b[Width-1:0];
      end else if (!trial_1b[TrialWidth-1]) begin
        step_digit = 2'd1;
        step_rem = trial_1b[Width-1:0];
      end else begin
        step_digit = 2'd0;
        step_rem = trial_rem[Width-1:0];
      end
    end

    always_ff @(posedge clk_i) begin
      if (state_q == DIV_NORM) begin
        divisor3_q <= {2'b0, divisor_q} + {1'b0, divisor_q, 1'b0};
      end
    end
  end else begin : g_radix2
    always_comb begin
      if (!trial_1b[TrialWidth-1]) begin
        step_digit = 1'b1;
        step_rem = trial_1b[Width-1:0];
      end else begin
        step_digit = 1'b0;
        step_rem = trial_rem[Width-1:0];
      end
    end
  end

  // FIX and the result: the selected word, negated in FIX when its sign differs
  logic             result_rem;
  logic [Width-1:0] result_word;
  logic [Width-1:0] result_negated;

  assign result_rem = (op_q == DIV_REM) || (op_q == DIV_REMU);
  assign result_word = result_rem ? rem_q : quo_q;
  assign result_negated = ~result_word + Width'(1);

  // ---------------------------------------------------------------------------------------------
  // State and iteration count
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    state_d = state_q;
    iter_cnt_d = iter_cnt_q;
    unique case (state_q)
      DIV_IDLE: begin
        if (start_i) begin
          if (start_special) begin
            state_d = DIV_DONE;
          end else if (start_a_neg || start_b_neg) begin
            state_d = DIV_ABS;
          end else begin
            state_d = DIV_NORM;
          end
        end
      end
      DIV_ABS: state_d = DIV_NORM;
      DIV_NORM: begin
        iter_cnt_d = norm_iters;
        if (norm_iters != '0) begin
          state_d = DIV_ITER;
        end else begin
          state_d = negate_q ? DIV_FIX : DIV_DONE;
        end
      end
      DIV_ITER: begin
        iter_cnt_d = iter_cnt_q - CountWidth'(1);
        if (iter_cnt_q == CountWidth'(1)) begin
          state_d = negate_q ? DIV_FIX : DIV_DONE;
        end
      end
      DIV_FIX: state_d = DIV_DONE;
      DIV_DONE: begin
        if (ack_i) begin
          state_d = DIV_IDLE;
        end
      end
      default: state_d = DIV_IDLE;
    endcase
    if (kill_i) begin
      state_d = DIV_IDLE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= DIV_IDLE;
      iter_cnt_q <= '0;
      op_q <= DIV_DIV;
      negate_q <= 1'b0;
      dividend_neg_q <= 1'b0;
      divisor_neg_q <= 1'b0;
    end else begin
      state_q <= state_d;
      iter_cnt_q <= iter_cnt_d;
      if (accept) begin
        op_q <= op_i;
        negate_q <= start_negate && !start_special;
        dividend_neg_q <= start_a_neg;
        divisor_neg_q <= start_b_neg;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Datapath registers (enabled per state, no reset)
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (accept) begin
      dividend_q <= a_i;
      divisor_q <= b_i;
    end else if (state_q == DIV_ABS) begin
      dividend_q <= dividend_abs;
      divisor_q <= divisor_abs;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      // Division by zero: quotient all ones, remainder a. Overflow: quotient a, remainder 0.
      rem_q <= start_div_zero ? a_i : '0;
      quo_q <= start_div_zero ? '1 : a_i;
    end else if (state_q == DIV_NORM) begin
      rem_q <= norm_shifted[2*Width-1:Width];
      quo_q <= norm_shifted[Width-1:0];
    end else if (state_q == DIV_ITER) begin
      rem_q <= step_rem;
      quo_q <= {quo_q[Width-1-BitsPerIter:0], step_digit};
    end else if (state_q == DIV_FIX) begin
      if (result_rem) begin
        rem_q <= result_negated;
      end else begin
        quo_q <= result_negated;
      end
    end
  end

  assign busy_o = (state_q != DIV_IDLE) && (state_q != DIV_DONE);
  assign done_o = (state_q == DIV_DONE);
  assign result_o = result_word;

`ifndef SYNTHESIS
  ib_iter_unit_sva #(
    .MaxLatency(MaxLatency),
    .Unit      ("ib_div")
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
    (state_q == DIV_ITER) |-> (iter_cnt_q != '0) && (iter_cnt_q <= CountWidth'(MaxIters)))
  else $error("ib_div: iteration count out of range");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == DIV_ITER) |-> (rem_q < divisor_q))
  else $error("ib_div: partial remainder not below the divisor");
`endif

endmodule
