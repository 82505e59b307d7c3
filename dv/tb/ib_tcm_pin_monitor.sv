// ib_tcm_pin_monitor: test-bench checker bound into every TCM bank (ib_tcm_bank): the inputs
// of the bank's RAM wrapper (u_ram: req_i, we_i, addr_i, wdata_i, the macro's pins in a
// layout) may change only at a rising edge of the bank's clock, as a synchronous macro's setup
// and hold windows require; zero-delay simulation shows a change that an asynchronous reset
// or another clock's flop makes inside the cycle as a change at a time that is no rising edge.
// Each change is timed against the last rising edge; a change in the time step of a rising
// edge that runs before that edge's own record is told apart by the clock being high exactly
// one measured period after the last edge. Reports go to ib_tcm_pin_log (ib_env_pkg), which
// counts them while a test has enabled it; the core's writes into the bank are counted at
// the edges. Latency: none. Handshakes: none.
module ib_tcm_pin_monitor #(
  parameter int unsigned RowBits = 11,
  parameter int unsigned CodeBits = 39
) (
  // ---------------------------------------------------------------- clock and reset
  input logic                clk_i,
  input logic                rst_ni,
  // ---------------------------------------------------------------- the RAM wrapper's inputs
  input logic                ram_req,
  input logic                ram_we,
  input logic [RowBits-1:0]  ram_addr,
  input logic [CodeBits-1:0] ram_wcode,
  // ---------------------------------------------------------------- the core's ownership
  input logic                core_own
);
  int unsigned id;
  time         last_rise;
  time         period;
  bit          armed;    // the power-on reset has ended and two edges were seen
  int unsigned rises;

  initial begin
    id = ib_env_pkg::ib_tcm_pin_log::register_bank($sformatf("%m"));
    last_rise = 0;
    period = 0;
    armed = 1'b0;
    rises = 0;
  end

  // Level-sensitive on the clock, so that the record of an edge is written at once (blocking)
  // for the change checks of the same time step.
  always @(clk_i) begin
    if (clk_i === 1'b1) begin
      if (rises != 0) period = $time - last_rise;
      last_rise = $time;
      ib_env_pkg::ib_tcm_pin_log::last_rise = $time;
      if (rises < 2) rises++;
      armed = rst_ni === 1'b1 && rises >= 2;
      if (armed && ram_req === 1'b1 && ram_we === 1'b1 && core_own === 1'b1) begin
        ib_env_pkg::ib_tcm_pin_log::note_core_write(id);
      end
    end
  end

  function automatic bit at_edge();
    return $time == last_rise || (clk_i === 1'b1 && $time - last_rise == period);
  endfunction

  always @(ram_req) begin
    if (armed && !at_edge()) begin
      ib_env_pkg::ib_tcm_pin_log::note_off_edge(id, "req_i", $time, last_rise);
    end
  end
  always @(ram_we) begin
    if (armed && !at_edge()) begin
      ib_env_pkg::ib_tcm_pin_log::note_off_edge(id, "we_i", $time, last_rise);
    end
  end
  always @(ram_addr) begin
    if (armed && !at_edge()) begin
      ib_env_pkg::ib_tcm_pin_log::note_off_edge(id, "addr_i", $time, last_rise);
    end
  end
  always @(ram_wcode) begin
    if (armed && !at_edge()) begin
      ib_env_pkg::ib_tcm_pin_log::note_off_edge(id, "wdata_i", $time, last_rise);
    end
  end
endmodule

bind ib_tcm_bank ib_tcm_pin_monitor #(
  .RowBits (RowBits),
  .CodeBits(CodeBits)
) u_pin_monitor (
  .clk_i    (clk_i),
  .rst_ni   (rst_ni),
  .ram_req  (u_ram.req_i),
  .ram_we   (u_ram.we_i),
  .ram_addr (u_ram.addr_i),
  .ram_wcode(u_ram.wdata_i),
  .core_own (core_own_i)
);
