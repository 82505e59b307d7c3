// ib_periph_timeout: peripheral-port timeout unit between the load-store unit and the pp_ pins.
//
// Transparent while the pins answer in time. A request still waiting limit_i cycles after its
// start is completed toward the load-store unit with err; the pins then keep the request from
// a copy until their late ready, which is dropped, and a new request waits meanwhile. Error
// answers of the pins are passed on and logged. Injection: the next request does not reach
// the pins and completes with err after one cycle (error) or at its limit (timeout)
// (doc/fault.rst, "Peripheral timeout unit").
// Latency: none while transparent; event_o is a register, one cycle after the completion.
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
  logic            fwd_q;        // it has been on the pins since an earlier cycle
  logic            orphan_q;     // the pins hold a timed-out request until their ready
  pp_inj_e         inj_q;        // injection applied to the request in progress
  logic [TmoW-1:0] cnt_q;        // cycles since the start
  periph_req_t     req_q;        // the request in progress (for the log and the orphan copy)
  periph_req_t     orphan_req_q;

  logic start;
  logic inj_take;
  logic fwd_start;      // the request starts on the pins in this cycle
  logic fwd_late;       // a waiting request reaches the pins in this cycle
  logic pins_done;      // the pins complete the request
  logic timeout;
  logic inj_err_done;
  logic complete;

  assign start = !busy_q && (core_req_i.rd || core_req_i.wr);
  assign inj_take = start && ((inj_mode_i == PP_INJ_ERROR) || (inj_mode_i == PP_INJ_TIMEOUT));
  assign inj_taken_o = inj_take;
  assign fwd_start = start && !inj_take && !orphan_q;
  assign pins_done = busy_q && fwd_q && !orphan_q && pin_rsp_i.ready;
  assign inj_err_done = busy_q && (inj_q == PP_INJ_ERROR);
  assign timeout = busy_q && !pins_done && !inj_err_done && (limit_i != '0) &&
                   (cnt_q >= limit_i);
  assign fwd_late = busy_q && !fwd_q && !orphan_q && (inj_q == PP_INJ_NONE) && !timeout;
  assign complete = pins_done || inj_err_done || timeout;

  // ---------------------------------------------------------------------------------------------
  // Control state
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      fwd_q <= 1'b0;
      inj_q <= PP_INJ_NONE;
    end else if (start) begin
      busy_q <= 1'b1;
      fwd_q <= fwd_start;
      inj_q <= inj_take ? inj_mode_i : PP_INJ_NONE;
    end else if (complete) begin
      busy_q <= 1'b0;
      fwd_q <= 1'b0;
      inj_q <= PP_INJ_NONE;
    end else if (fwd_late) begin
      fwd_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      orphan_q <= 1'b0;
    end else if (timeout && fwd_q) begin
      orphan_q <= 1'b1;
    end else if (orphan_q && pin_rsp_i.ready) begin
      orphan_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_q <= '0;
    end else if (start) begin
      cnt_q <= TmoW'(1);
    end else if (busy_q && (cnt_q != '1)) begin
      cnt_q <= cnt_q + TmoW'(1);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Request copies
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (start) begin
      req_q <= core_req_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (timeout && fwd_q) begin
      orphan_req_q <= req_q;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Pins and response
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    pin_req_o = '0;
    if (orphan_q) begin
      // Gone in the cycle of the pins' late ready, as a request of the load-store unit is.
      pin_req_o = pin_rsp_i.ready ? '0 : orphan_req_q;
    end else if (timeout && fwd_q) begin
      // The completion toward the load-store unit lets it drop its request in this cycle: the
      // pins keep the copy, which is the orphan from the next cycle on.
      pin_req_o = req_q;
    end else if (fwd_start || fwd_late || (busy_q && fwd_q)) begin
      pin_req_o = core_req_i;
    end
  end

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
      event_d.addr = req_q.addr;
      event_d.be = req_q.be;
      event_d.syndrome[1:0] = timeout ? PpSynTimeout : PpSynError;
      event_d.syndrome[PpSynInjected] = (inj_q != PP_INJ_NONE);
      event_d.syndrome[PpSynWrite] = req_q.wr;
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
                                 (busy_q && fwd_q || orphan_q) && !pin_rsp_i.ready |=>
                                 pin_rsp_i.ready || $stable(pin_req_o));
  // The load-store unit holds its request until it completes.
  a_core_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                 busy_q && !complete |-> $stable(core_req_i));
  // Exactly one completion per request.
  a_one_completion : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                      $onehot0({pins_done, inj_err_done, timeout}));
  a_never_rd_wr : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                   !(core_req_i.rd && core_req_i.wr));
  // verilog_format: on
`endif

endmodule
