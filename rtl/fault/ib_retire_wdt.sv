// ib_retire_wdt: retire watchdog of the core.
//
// Counts cycles in which the core is awake (fetch enabled, not in wfi) and retires nothing.
// While the debug module halts the core the count pauses (holds) and nothing fires. At
// limit_i (0 disables) it sends one fatal event with the PC of the last retired instruction,
// then stays silent until the next retirement (doc/fault.rst, "Retire watchdog").
// Latency: event_o is a register, in the cycle after the counter reached the limit.
// Handshakes: none.
module ib_retire_wdt #(
  parameter type          retire_t = ib_if_pkg::ib_retire_t,
  localparam int unsigned LimitW = ib_fault_pkg::RwdtBits
) (
  // ---------------------------------------------------------------- clock and reset
  input  logic                     clk_i,
  input  logic                     rst_ni,
  // ---------------------------------------------------------------- core status
  input  retire_t [1:0]            retire_i,       // retire port, slot 0 older
  input  logic                     fetch_enable_i, // the core may run
  input  logic                     sleep_i,        // waiting in wfi
  input  logic                     halted_i,       // halted by debug
  // ---------------------------------------------------------------- configuration and event
  input  logic [LimitW-1:0]        limit_i,        // cycles, 0 disables
  output ib_if_pkg::ib_err_event_t event_o
);
  import ib_if_pkg::*;

  logic              retired;
  logic              awake;
  logic              fire;
  logic              fired_q;     // fired since the last retirement
  logic [LimitW-1:0] cnt_q;
  logic [31:0]       last_pc_q;

  assign retired = retire_i[0].valid || retire_i[1].valid;
  assign awake = fetch_enable_i && !sleep_i;
  assign fire = awake && !halted_i && !retired && !fired_q && (limit_i != '0) &&
                (cnt_q >= limit_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_q <= '0;
    end else if (retired || !awake) begin
      cnt_q <= '0;
    end else if (halted_i) begin
      cnt_q <= cnt_q;
    end else if (cnt_q != '1) begin
      cnt_q <= cnt_q + LimitW'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fired_q <= 1'b0;
    end else if (retired) begin
      fired_q <= 1'b0;
    end else if (fire) begin
      fired_q <= 1'b1;
    end
  end

  // The PC of the last retired instruction; reset so that the event is defined before any.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_pc_q <= '0;
    end else if (retire_i[1].valid) begin
      last_pc_q <= retire_i[1].pc;
    end else if (retire_i[0].valid) begin
      last_pc_q <= retire_i[0].pc;
    end
  end

  ib_err_event_t event_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
    end else begin
      event_q <= '0;
      if (fire) begin
        event_q.fatal <= 1'b1;
        event_q.src <= ERR_SRC_RETIRE_WDT;
        event_q.addr <= last_pc_q;
      end
    end
  end

  assign event_o = event_q;

`ifndef SYNTHESIS
  // verilog_format: off  (keeps the assertions laid out by hand)
  // One event per stall: no second event before a retirement.
  a_fire_once : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                 fire |=> !fire);
  // Nothing fires while the core is halted by debug.
  a_halt_quiet : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                  halted_i |-> !fire);
  // verilog_format: on
`endif

endmodule
