// ib_lsu_io: the load-store unit's peripheral port and system-register port.
//
// The memory stage decides an access (issue_i, only while busy_o is low, so there is one access
// at a time and accesses stay in program order); the request leaves from registers in the next
// cycle. Peripheral port: the request (rd or wr) is on the port in its first cycle and stays
// there while the peripheral answers ready low; ready high in a later cycle completes it, with
// read data and err, which are registered here: a peripheral load answers the memory stage
// from that register one cycle later (an err is a precise access fault), so no path leads
// from the port's inputs into the load-store unit's answer; the only path from an input to an
// output is ready gating rd and wr (two gates). A peripheral store is posted: it answers the
// memory stage in its first cycle on the port; the port stays busy until ready, and an err
// then is reported on err_event_o (ERR_SRC_PERIPH_TIMEOUT, address, byte enables) one cycle
// later. System-register port: valid for one cycle, rdata and err in the next, which is when
// the access answers (an err is a precise access fault for a load and a store).
// Latency: peripheral store answers 1 cycle after issue_i, peripheral load 3 + wait states,
// system-register access 2. Handshakes: the peripheral port's ready; the system-register bus
// never waits.
module ib_lsu_io #(
  parameter type periph_req_t = ib_if_pkg::ib_periph_req_t,
  parameter type periph_rsp_t = ib_if_pkg::ib_periph_rsp_t,
  parameter type sysreg_req_t = ib_if_pkg::ib_sysreg_req_t,
  parameter type sysreg_rsp_t = ib_if_pkg::ib_sysreg_rsp_t,
  parameter type err_event_t = ib_if_pkg::ib_err_event_t
) (
  // ---------------------------------------------------------------- clock and reset
  input  logic        clk_i,              // core clock
  input  logic        rst_ni,             // asynchronous reset, active low
  // ---------------------------------------------------------------- memory stage
  input  logic        issue_i,            // start the access of the memory stage
  input  logic        sysreg_i,           // it targets the system-register port
  input  logic        we_i,               // it is a store
  input  logic [31:2] addr_i,             // word address
  input  logic [3:0]  be_i,
  input  logic [31:0] wdata_i,            // lane-replicated store data
  input  logic        user_i,             // U-mode access
  output logic        busy_o,             // an access is outstanding
  output logic        done_o,             // the memory-stage access answers now
  output logic [31:0] rdata_o,            // with done_o: the word read
  output logic        err_o,              // with done_o: precise access fault
  // ---------------------------------------------------------------- peripheral port
  output periph_req_t periph_req_o,
  input  periph_rsp_t periph_rsp_i,
  // ---------------------------------------------------------------- system-register port
  output logic        sysreg_req_valid_o, // one cycle per access
  output sysreg_req_t sysreg_req_o,
  input  sysreg_rsp_t sysreg_rsp_i,       // in the cycle after the request
  // ---------------------------------------------------------------- posted-store errors
  output err_event_t  err_event_o         // a peripheral store completed with err
);
  import ib_if_pkg::*;

  // ---------------------------------------------------------------- request registers
  logic        pp_pend_q;        // a peripheral request is on the port or waiting
  logic        pp_pend_d;
  logic        pp_first_q;       // its first cycle on the port
  logic        sr_valid_q;       // system-register request in this cycle
  logic        sr_rsp_q;         // system-register response in this cycle
  logic        we_q;
  logic [31:0] addr_q;
  logic [3:0]  be_q;
  logic [31:0] wdata_q;
  logic        user_q;
  logic        pp_complete;      // the waiting peripheral request completes now
  logic        pp_ans_q;         // a peripheral load's answer is in its register
  logic [31:0] pp_rdata_q;
  logic        pp_err_q;
  err_event_t  err_event_q;
  err_event_t  err_event_d;

  // The peripheral's ready in a cycle answers the request of the cycle before.
  assign pp_complete = pp_pend_q && !pp_first_q && periph_rsp_i.ready;

  always_comb begin
    pp_pend_d = pp_pend_q;
    if (issue_i && !sysreg_i) begin
      pp_pend_d = 1'b1;
    end else if (pp_complete) begin
      pp_pend_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pp_pend_q <= 1'b0;
      pp_first_q <= 1'b0;
      sr_valid_q <= 1'b0;
      sr_rsp_q <= 1'b0;
      pp_ans_q <= 1'b0;
    end else begin
      pp_ans_q <= pp_complete && !we_q;
      pp_pend_q <= pp_pend_d;
      pp_first_q <= issue_i && !sysreg_i;
      sr_valid_q <= issue_i && sysreg_i;
      sr_rsp_q <= sr_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_i) begin
      we_q <= we_i;
      addr_q <= {addr_i, 2'b00};
      be_q <= be_i;
      wdata_q <= wdata_i;
      user_q <= user_i;
    end
  end

  // Answer register of a peripheral load: loaded as ready completes it.
  always_ff @(posedge clk_i) begin
    if (pp_complete) begin
      pp_rdata_q <= periph_rsp_i.rdata;
      pp_err_q <= periph_rsp_i.err;
    end
  end

  assign busy_o = pp_pend_q || sr_valid_q || sr_rsp_q || pp_ans_q;

  // ---------------------------------------------------------------- ports
  // The request stays on the port until the cycle in which ready completes it.
  logic pp_on_port;

  assign pp_on_port = pp_pend_q && (pp_first_q || !periph_rsp_i.ready);

  always_comb begin
    periph_req_o = '0;
    periph_req_o.rd = pp_on_port && !we_q;
    periph_req_o.wr = pp_on_port && we_q;
    periph_req_o.addr = addr_q;
    periph_req_o.be = be_q;
    periph_req_o.wdata = wdata_q;
  end

  always_comb begin
    sysreg_req_o = '0;
    sysreg_req_o.we = we_q;
    sysreg_req_o.addr = addr_q[15:0];
    sysreg_req_o.be = be_q;
    sysreg_req_o.wdata = wdata_q;
    sysreg_req_o.user = user_q;
  end

  assign sysreg_req_valid_o = sr_valid_q;

  // ---------------------------------------------------------------- answer to the memory stage
  always_comb begin
    if (sr_rsp_q) begin
      done_o = 1'b1;
      rdata_o = sysreg_rsp_i.rdata;
      err_o = sysreg_rsp_i.err;
    end else begin
      // A posted store answers in its first cycle, a load from its answer register.
      done_o = (pp_first_q && we_q) || pp_ans_q;
      rdata_o = pp_rdata_q;
      err_o = pp_ans_q && pp_err_q;
    end
  end

  // ---------------------------------------------------------------- posted-store error event
  always_comb begin
    err_event_d = '0;
    if (pp_complete && we_q && periph_rsp_i.err) begin
      err_event_d.uncorrected = 1'b1;
      err_event_d.src = ERR_SRC_PERIPH_TIMEOUT;
      err_event_d.addr = addr_q;
      err_event_d.be = be_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_event_q <= '0;
    end else begin
      err_event_q <= err_event_d;
    end
  end

  assign err_event_o = err_event_q;

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  // One access at a time: a new one starts only when none is outstanding.
  a_io_issue_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_i |-> !busy_o);
  a_io_answer_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pp_ans_q |=> !pp_ans_q)
  else $error("ib_lsu_io: peripheral answer given twice");
  a_io_one_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(pp_pend_q && (sr_valid_q || sr_rsp_q)));
  a_periph_rd_wr :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(periph_req_o.rd && periph_req_o.wr));
  // A waiting peripheral request is held with a stable payload until ready completes it.
  a_periph_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    periph_req_o.rd || periph_req_o.wr |=> pp_pend_q && $stable(
    {we_q, addr_q, be_q, wdata_q}
  ));
  a_periph_req_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
    {periph_req_o.rd, periph_req_o.wr}
  ));
  a_sysreg_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(sysreg_req_valid_o));
`endif

endmodule
