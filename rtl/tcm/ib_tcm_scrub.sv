// ib_tcm_scrub: background scrubber of one TCM.
//
// Every interval_i cycles it asks to read the next word of the TCM (word addresses in order,
// wrapping), at the scrubber's priority in ib_tcm_bank_arb (lowest, or above the core and the
// AXI side once starved). The read is decoded like any other: a single error is corrected
// and written back through the bank's correction register, and every error is reported with
// the scrubber as its source. The interval counts from the grant of the previous read; a new
// interval_i applies to the count in progress, not to a read already requested, which stays
// requested until granted. interval_i = 0 turns the scrubber off.
// Latency: none. Handshakes: req_valid_o held until req_gnt_i.
module ib_tcm_scrub #(
  parameter int unsigned  Words = 32768,
  parameter int unsigned  Banks = 4,
  localparam int unsigned BankBits = $clog2(Banks),
  localparam int unsigned RowBits = $clog2(Words / Banks)
) (
  // ---------------------------------------------------------------- clock and reset
  input  logic                clk_i,       // core clock
  input  logic                rst_ni,      // asynchronous reset, active low
  input  logic                enable_i,    // initializer done
  input  logic [31:0]         interval_i,  // cycles between two reads (a register), 0: off
  // ---------------------------------------------------------------- scrub read request
  output logic                req_valid_o,
  output logic [BankBits-1:0] req_bank_o,
  output logic [RowBits-1:0]  req_row_o,
  input  logic                req_gnt_i
);
  localparam int unsigned WordBits = BankBits + RowBits;
  typedef logic [WordBits-1:0] word_t;
  typedef logic [31:0] timer_t;

  if (!ib_pkg::is_pow2(Words) || !ib_pkg::is_pow2(Banks) || Words < 2 * Banks) begin : g_bad_size
    $fatal(1, "ib_tcm_scrub: Words %0d, Banks %0d: powers of two, Words >= 2*Banks", Words, Banks);
  end

  timer_t timer_q;
  word_t  word_q;
  logic   on;
  logic   due;
  logic   pending_q;  // a read was requested and not granted

  // The timer counts up to interval_i - 1 and waits there until the read is granted; a
  // smaller interval_i makes a count already past it due at once.
  assign on = (interval_i != '0);
  assign due = on && (pending_q || (timer_q >= (interval_i - timer_t'(1))));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
    end else if (enable_i) begin
      pending_q <= due && !req_gnt_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timer_q <= '0;
      word_q <= '0;
    end else if (enable_i) begin
      if (!on) begin
        timer_q <= '0;
      end else if (due && req_gnt_i) begin
        timer_q <= '0;
        word_q <= word_q + word_t'(1);
      end else if (!due) begin
        timer_q <= timer_q + timer_t'(1);
      end
    end
  end

  assign req_valid_o = enable_i && due;
  assign req_bank_o = word_q[BankBits-1:0];
  assign req_row_o = word_q[WordBits-1:BankBits];

`ifndef SYNTHESIS
  logic req_wait;   // scrub read requested and not granted
  logic [BankBits+RowBits-1:0] req_word;

  assign req_wait = req_valid_o && !req_gnt_i;
  assign req_word = {req_row_o, req_bank_o};

  a_gnt_when_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_gnt_i |-> req_valid_o);
  // A waiting read is held unless the interval register turns the scrubber off.
  a_req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_wait && on |=> req_valid_o || !on);
  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_wait |=> $stable(req_word));
`endif

endmodule
