// tb_fault_pp: self-checking test of ib_periph_timeout.
//
// A load-store-unit model issues reads and writes and holds each until ready; a pins model
// answers after a chosen number of cycles, with or without err, or only when told. Every
// expectation comes from doc/fault.rst ("Peripheral timeout unit"): the request on the pins in
// the cycle after its start, completion in the cycle the pins answer when it is at most the
// limit after the request reached the pins (the limit cycle included), else completion with
// err exactly at the limit, the pins keeping the request until their
// late answer, a new request waiting meanwhile, injection of an error and a timeout that never
// reach the pins, limit 0, and the event of each error or timeout one cycle after it. Prints
// PASS tb_fault_pp or FAIL tb_fault_pp as its last line.
module tb_fault_pp;
  import "DPI-C" function void exit(int code);
  import ib_pkg::*;
  import ib_if_pkg::*;
  import ib_fault_pkg::*;

  logic clk;
  logic rst_n;
  longint unsigned cycle;
  int unsigned errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  ib_periph_req_t core_req;
  ib_periph_rsp_t core_rsp;
  ib_periph_req_t pin_req;
  ib_periph_rsp_t pin_rsp;
  logic [15:0]    limit;
  pp_inj_e        inj_mode;
  logic           inj_taken;
  ib_err_event_t  ev;

  ib_periph_timeout u_dut (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .core_req_i (core_req),
    .core_rsp_o (core_rsp),
    .pin_req_o  (pin_req),
    .pin_rsp_i  (pin_rsp),
    .limit_i    (limit),
    .inj_mode_i (inj_mode),
    .inj_taken_o(inj_taken),
    .event_o    (ev)
  );

  task automatic fail(string msg);
    errors++;
    if (errors <= 30) $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Pins model: answers the request on the pins after pin_delay cycles (0: only on pin_kick)
  // ---------------------------------------------------------------------------------------------
  int unsigned     pin_delay;
  bit              pin_err;
  bit              pin_kick;
  bit              pin_busy;
  int unsigned     pin_age;      // rising edges since the request appeared on the pins
  ib_periph_req_t  pin_held;
  int unsigned     pin_requests;

  // ready in the cycle pin_age == pin_delay: d cycles after the start cycle
  always @(negedge clk) begin
    pin_rsp.ready = 1'b0;
    pin_rsp.err = 1'b0;
    pin_rsp.rdata = 32'hBAD0_BAD0;
    if (rst_n && pin_busy && ((pin_delay != 0 && pin_age == pin_delay) || pin_kick)) begin
      pin_rsp.ready = 1'b1;
      pin_rsp.err = pin_err;
      pin_rsp.rdata = pin_held.addr ^ 32'h0F0F_0000;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pin_busy = 0;
    end else if (pin_busy) begin
      // The request stays while ready is low and may leave in the cycle of ready
      // (doc/architecture.rst, "Peripheral port").
      if (!pin_rsp.ready && pin_req != pin_held) begin
        fail("request on the pins changed before their ready");
      end
      if (pin_rsp.ready) pin_busy = 0;
      else pin_age++;
    end else if (pin_req.rd || pin_req.wr) begin
      pin_busy = 1;
      pin_age = 1;
      pin_held = pin_req;
      pin_requests++;
    end
  end

  // The injection register clears when the unit takes it.
  always @(posedge clk) begin
    if (inj_taken) inj_mode <= PP_INJ_NONE;
  end

  // ---------------------------------------------------------------------------------------------
  // Events seen
  // ---------------------------------------------------------------------------------------------
  ib_err_event_t   ev_seen[$];
  longint unsigned ev_cycle[$];
  longint unsigned pc;           // rising edges since the start
  longint unsigned last_done;    // edge that sampled the last completion

  always @(posedge clk) begin
    pc++;
    if (rst_n && (ev.uncorrected || ev.corrected || ev.fatal)) begin
      ev_seen.push_back(ev);
      ev_cycle.push_back(pc);
    end
    if (rst_n && core_rsp.ready) last_done = pc;
  end

  // ---------------------------------------------------------------------------------------------
  // Load-store-unit model: one request, held until ready; returns the completion
  // ---------------------------------------------------------------------------------------------
  task automatic request(input bit write, input logic [31:0] addr, output longint unsigned start,
                         output longint unsigned done, output bit err, output logic [31:0] rdata);
    @(negedge clk);
    core_req.rd = !write;
    core_req.wr = write;
    core_req.addr = addr;
    core_req.be = write ? 4'b0110 : 4'b1111;
    core_req.wdata = addr ^ 32'h1111_1111;
    // The request is on the port from this cycle (the start cycle, 0); ready in cycle k is
    // seen at the (k + 1)-th rising edge from here.
    start = 0;
    done = 0;
    forever begin
      @(posedge clk);
      if (core_rsp.ready) break;
      done++;
    end
    err = core_rsp.err;
    rdata = core_rsp.rdata;
    @(negedge clk);
    core_req = '0;
  endtask

  // Check one access: pins answer after delay d (0: never by themselves).
  task automatic check(string what, bit write, int unsigned d, bit perr, int unsigned want_len,
                       bit want_err, bit want_event, logic [1:0] want_syn, bit injected = 0);
    longint unsigned s;
    longint unsigned c;
    bit e;
    logic [31:0] r;
    logic [31:0] addr;
    int unsigned n_ev;
    addr = 32'h4000_0000 + 32'($urandom_range(1023) * 4);
    pin_delay = d;
    pin_err = perr;
    n_ev = ev_seen.size();
    request(write, addr, s, c, e, r);
    if (c - s != want_len)
      fail($sformatf("%s: completed %0d cycles after the start, expected %0d", what, c - s, want_len
           ));
    if (e != want_err) fail($sformatf("%s: err %0d, expected %0d", what, e, want_err));
    if (!write && !want_err && r != (addr ^ 32'h0F0F_0000))
      fail($sformatf("%s: rdata %h", what, r));
    if (want_err && !(d != 0 && d <= limit) && r != 0) fail($sformatf("%s: rdata not 0", what));
    repeat (2) @(negedge clk);
    if (want_event) begin
      if (ev_seen.size() != n_ev + 1) begin
        fail($sformatf("%s: %0d events, expected 1", what, ev_seen.size() - n_ev));
      end else begin
        ib_err_event_t x;
        x = ev_seen[n_ev];
        if (ev_cycle[n_ev] != last_done + 1)
          fail($sformatf("%s: event not one cycle after completion", what));
        if (x.src != ERR_SRC_PERIPH_TIMEOUT || !x.uncorrected || x.addr != addr ||
            x.syndrome[1:0] != want_syn || x.syndrome[2] != injected || x.syndrome[3] != write ||
            x.be != (write ? 4'b0110 : 4'b1111))
          fail(
            $sformatf(
            "%s: event fields wrong (src %0d addr %h syndrome %h)", what, x.src, x.addr, x.syndrome
            ));
      end
    end else if (ev_seen.size() != n_ev) begin
      fail($sformatf("%s: unexpected event", what));
    end
  endtask

  initial begin
    longint unsigned s;
    longint unsigned c;
    bit e;
    logic [31:0] r;
    int unsigned np;

    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    core_req = '0;
    pin_delay = 1;
    pin_err = 0;
    pin_kick = 0;
    pin_requests = 0;
    pc = 0;
    last_done = 0;
    limit = 16'd10;
    inj_mode = PP_INJ_NONE;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    check("single cycle read", 0, 1, 0, 2, 0, 0, 2'd0);
    check("single cycle write", 1, 1, 0, 2, 0, 0, 2'd0);
    check("wait states", 0, 6, 0, 7, 0, 0, 2'd0);
    check("answer one cycle before the limit", 0, 9, 0, 10, 0, 0, 2'd0);
    check("answer at the limit wins", 0, 10, 0, 11, 0, 0, 2'd0);
    check("error answer", 1, 3, 1, 4, 1, 1, PpSynError);
    check("error answer at the limit", 0, 10, 1, 11, 1, 1, PpSynError);
    // One cycle past the limit: timeout at the limit, the pins keep the request, late answer
    check("answer after the limit", 0, 11, 0, 11, 1, 1, PpSynTimeout);
    repeat (3) @(negedge clk);
    if (pin_busy) fail("the pins' late answer did not end the request");
    // A pins answer that never comes by itself: the next request waits, then times out too
    np = pin_requests;
    check("no answer", 1, 0, 0, 11, 1, 1, PpSynTimeout);
    check("request behind an unanswered one", 0, 0, 0, 11, 1, 1, PpSynTimeout);
    if (pin_requests != np + 1) fail("a request reached the pins while they held another");
    // The late answer comes while a new request waits: that one reaches the pins next cycle
    fork
      begin
        pin_delay = 0;
        request(0, 32'h4000_0100, s, c, e, r);
      end
      begin
        repeat (4) @(negedge clk);
        pin_kick = 1;
        @(negedge clk);
        pin_kick = 0;
        // the pins model answers the waiting request 2 cycles after it reaches the pins
        @(posedge clk);
        pin_delay = 2;
      end
    join
    if (pin_requests != np + 2) fail("the waiting request did not reach the pins");
    if (e) fail("the waiting request completed with err although the pins answered in time");
    // Late answer in cycle 3, the request on the pins in cycle 4, their answer in cycle 6.
    if (c - s != 6)
      fail($sformatf("waiting request completed after %0d cycles, expected 6", c - s));
    repeat (3) @(negedge clk);

    // Injection
    np = pin_requests;
    @(negedge clk);
    inj_mode = PP_INJ_ERROR;
    check("injected error", 0, 1, 0, 1, 1, 1, PpSynError, 1);
    if (inj_mode != PP_INJ_NONE) fail("injected error not taken");
    inj_mode = PP_INJ_TIMEOUT;
    check("injected timeout", 1, 1, 0, 11, 1, 1, PpSynTimeout, 1);
    if (inj_mode != PP_INJ_NONE) fail("injected timeout not taken");
    if (pin_requests != np) fail("an injected request reached the pins");
    check("after injection", 0, 2, 0, 3, 0, 0, 2'd0);

    // Limit 0: no timeout
    limit = 16'd0;
    check("limit 0, late answer", 0, 300, 0, 301, 0, 0, 2'd0);

    if (errors == 0) begin
      $display("PASS tb_fault_pp");
    end else begin
      $display("FAIL tb_fault_pp (%0d errors)", errors);
    end
    $finish;
  end

  initial begin
    #200000;
    $display("FAIL tb_fault_pp (time-out)");
    $finish;
  end

endmodule
