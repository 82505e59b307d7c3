// ib_periph_timeout: peripheral-port timeout unit between the load-store unit and the pp_ pins.
//
// The pins are driven from registers: a request the load-store unit presents in cycle S is
// copied and reaches the pins in cycle S + 1; addr, be and wdata come from the copy, rd and wr
// from their registers gated by pp_ready_i (gone in the cycle of the pins' ready), so no data
// field and no request depends on the load-store unit's side in the same cycle. A request
// still waiting limit_i cycles after it reached the pins is completed toward the load-store
// unit with err; the pins then keep the copy until their late ready, which is dropped, and a
// new request waits meanwhile. Error answers of the pins are passed on and logged. Injection:
// the next request does not reach the pins and completes with err after one cycle (error) or
// at its limit (timeout) (doc/fault.rst, "Peripheral timeout unit").
// Latency: one cycle from the load-store unit to the pins; the pins' ready, rdata and err pass
// to the load-store unit in the same cycle; event_o is a register, one cycle after completion.
// Handshakes: a request (rd or wr) is held by the load-store unit until ready; the cycle with
// ready completes it; the next request starts one cycle later at the earliest.
module ib_periph_timeout #(
  parameter type          periph_req_t = ib_if_pkg::ib_periph_req_t,
  parameter type          periph_rsp_t = ib_if_pkg::ib_periph_rsp_t,
  localparam int unsigned TmoW = ib_fault_pkg::TmoBits
) (
  // ---------------------------------------------------------------- clock and reset
  input  logic                     clk_i,
  input  logic                     rst_ni,
  // ---------------------------------------------------------------- load-store unit side
  input  periph_req_t              core_req_i,
  output periph_rsp_t              core_rsp_o,
  // ---------------------------------------------------------------- pins side
  output periph_req_t              pin_req_o,
  input  periph_rsp_t              pin_rsp_i,
  // ---------------------------------------------------------------- configuration
  input  logic [TmoW-1:0]          limit_i,       // cycles, 0 disables
  input  ib_fault_pkg::pp_inj_e    inj_mode_i,    // armed injection
  output logic                     inj_taken_o,   // the armed injection was taken
  // ---------------------------------------------------------------- events
  output ib_if_pkg::ib_err_event_t event_o
);
  import ib_if_pkg::*;
  import ib_fault_pkg::*;

  logic            busy_q;       // a request is in progress
  logic            fwd_q;        // it is on the pins (from the cycle after its copy is loaded)
  logic            orphan_q;     // the pins hold a timed-out request until their ready
  pp_inj_e         inj_q;        // injection applied to the request in progress
  logic [TmoW-1:0] cnt_q;        // cycles since the request reached (or would reach) the pins
  logic [31:0]     log_addr_q;   // the request in progress, for the log
  logic [3:0]      log_be_q;
  logic            log_wr_q;
  // The request on the pins: rd and wr are control state, the rest a datapath copy.
  logic            pin_rd_q;
  logic            pin_wr_q;
  logic            pin_wait_q;   // it has been on the pins since an earlier cycle
  periph_req_t     pin_data_q;

  logic start;
  logic inj_take;
  logic pins_free;      // the pins hold no request after this cycle
  logic pin_load;       // the request in progress is copied to the pins in this cycle
  logic pin_answer;     // the pins answer the request they hold (ready after its first cycle)
  logic pins_done;      // the pins complete the request in progress
  logic timeout;
  logic inj_err_done;
  logic complete;

  assign start = !busy_q && (core_req_i.rd || core_req_i.wr);
  assign inj_take = start && ((inj_mode_i == PP_INJ_ERROR) || (inj_mode_i == PP_INJ_TIMEOUT));
  assign inj_taken_o = inj_take;
  assign pin_answer = pin_wait_q && pin_rsp_i.ready;
  assign pins_free = !orphan_q || pin_answer;
  assign pins_done = busy_q && fwd_q && !orphan_q && pin_answer;
  assign inj_err_done = busy_q && (inj_q == PP_INJ_ERROR);
  assign timeout = busy_q && !pins_done && !inj_err_done && (limit_i != '0) &&
                   (cnt_q >= limit_i);
  assign complete = pins_done || inj_err_done || timeout;
  // A new request is copied in its start cycle; one waiting behind an orphan is copied in the
  // cycle of the orphan's late ready, and so reaches the pins in the cycle after it.
  assign pin_load = pins_free && ((start && !inj_take) ||
                                  (busy_q && !fwd_q && (inj_q == PP_INJ_NONE) && !timeout));

  // ---------------------------------------------------------------------------------------------
  // Control state
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      inj_q <= PP_INJ_NONE;
    end else if (start) begin
      busy_q <= 1'b1;
      inj_q <= inj_take ? inj_mode_i : PP_INJ_NONE;
    end else if (complete) begin
      busy_q <= 1'b0;
      inj_q <= PP_INJ_NONE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_q <= 1'b0;
    end else if (pin_load) begin
      fwd_q <= 1'b1;
    end else if (complete) begin
      fwd_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      orphan_q <= 1'b0;
    end else if (timeout && fwd_q) begin
      orphan_q <= 1'b1;
    end else if (pin_answer) begin
      orphan_q <= 1'b0;
    end
  end

  // The counter starts at 0 in the cycle after the start, the cycle the request reaches the
  // pins when nothing holds it back.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_q <= '0;
    end else if (start) begin
      cnt_q <= '0;
    end else if (busy_q && (cnt_q != '1)) begin
      cnt_q <= cnt_q + TmoW'(1);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Pins
  // ---------------------------------------------------------------------------------------------
  // The copy on the pins is loaded from the load-store unit's request, which it holds unchanged
  // until its completion; the pins keep it after a timeout (the orphan) until their ready.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pin_rd_q <= 1'b0;
      pin_wr_q <= 1'b0;
      pin_wait_q <= 1'b0;
    end else if (pin_load) begin
      pin_rd_q <= core_req_i.rd;
      pin_wr_q <= core_req_i.wr;
      pin_wait_q <= 1'b0;
    end else if (pin_answer) begin
      pin_rd_q <= 1'b0;
      pin_wr_q <= 1'b0;
      pin_wait_q <= 1'b0;
    end else if (pin_rd_q || pin_wr_q) begin
      pin_wait_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pin_load) begin
      pin_data_q <= core_req_i;
    end
  end

  // rd and wr are gone in the cycle of the pins' ready: one gate from pp_ready_i to each.
  always_comb begin
    pin_req_o = pin_data_q;
    pin_req_o.rd = pin_rd_q && !pin_answer;
    pin_req_o.wr = pin_wr_q && !pin_answer;
  end

  // ---------------------------------------------------------------------------------------------
  // Request copy for the log
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (start) begin
      log_addr_q <= core_req_i.addr;
      log_be_q <= core_req_i.be;
      log_wr_q <= core_req_i.wr;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Response
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    core_rsp_o = '0;
    core_rsp_o.rdata = pin_rsp_i.rdata;
    if (pins_done) begin
      core_rsp_o.ready = 1'b1;
      core_rsp_o.err = pin_rsp_i.err;
    end else if (inj_err_done || timeout) begin
      core_rsp_o.ready = 1'b1;
      core_rsp_o.err = 1'b1;
      core_rsp_o.rdata = '0;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------------------------
  ib_err_event_t event_d;
  ib_err_event_t event_q;

  always_comb begin
    event_d = '0;
    if (timeout || inj_err_done || (pins_done && pin_rsp_i.err)) begin
      event_d.uncorrected = 1'b1;
      event_d.src = ERR_SRC_PERIPH_TIMEOUT;
      event_d.addr = log_addr_q;
      event_d.be = log_be_q;
      event_d.syndrome[1:0] = timeout ? PpSynTimeout : PpSynError;
      event_d.syndrome[PpSynInjected] = (inj_q != PP_INJ_NONE);
      event_d.syndrome[PpSynWrite] = log_wr_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
    end else begin
      event_q <= event_d;
    end
  end

  assign event_o = event_q;

`ifndef SYNTHESIS
  // verilog_format: off  (keeps the assertions laid out by hand)
  // A request on the pins stays there, unchanged, while the pins hold ready low; it leaves in
  // the cycle of their ready (doc/architecture.rst, "Peripheral port").
  a_pins_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                 (pin_rd_q || pin_wr_q) && !pin_answer |=>
                                 (pin_rd_q || pin_wr_q) && $stable(pin_data_q) &&
                                 $stable({pin_rd_q, pin_wr_q}));
  // The pins' fields come from registers: addr, be and wdata change only in the cycle after the
  // copy is loaded, and rd or wr rises only then (no pin follows the load-store unit's side in
  // the same cycle).
  a_pins_registered : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                       !pin_load |=>
                                       $stable({pin_req_o.addr, pin_req_o.be, pin_req_o.wdata}) &&
                                       !$rose(pin_req_o.rd) && !$rose(pin_req_o.wr));
  // A request that is neither injected nor held back by an orphan is on the pins in the cycle
  // after its start.
  a_pins_next_cycle : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                       start && !inj_take && !orphan_q |=>
                                       (pin_req_o.rd || pin_req_o.wr));
  // The load-store unit holds its request until it completes.
  a_core_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                 busy_q && !complete |-> $stable(core_req_i));
  // Exactly one completion per request.
  a_one_completion : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                      $onehot0({pins_done, inj_err_done, timeout}));
  a_never_rd_wr : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                   !(core_req_i.rd && core_req_i.wr));
  a_pins_known : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                  !$isunknown({pin_req_o.rd, pin_req_o.wr}));
  // verilog_format: on
`endif

endmodule
