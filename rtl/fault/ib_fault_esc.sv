// ib_fault_esc: NMI level, escalation, reset request and the sticky fault outputs.
//
// fault_nmi_o rises in the cycle after an NMI request and stays high until software writes
// NMI_ACK (a request in the cycle of the acknowledge keeps it high). With ESC_CTRL.TMR_EN the
// escalation timer counts the cycles fault_nmi_o stays high, except cycles halted by debug;
// at ESC_TIMEOUT it escalates. So do a class counter at or above its nonzero threshold, a
// bite of the windowed watchdog and a software request. An escalation sets safe_state_o and,
// with ESC_CTRL.RST_EN, rst_req_o, and adds its cause to a sticky record. fault_fatal_o,
// safe_state_o, the cause record and rst_req_o are on the power-on reset, the NMI and the
// timer on the core reset; while core_run_i is low (the core is in reset) no cause is taken
// or cleared and rst_req_o falls (doc/fault.rst, "NMI and escalation").
// Latency: every output is a register; fault_nmi_o, fault_fatal_o and safe_state_o one cycle
// after the request, rst_req_o one cycle after the escalation (a threshold two). Handshakes:
// none; ack_i, sw_req_i and cause_clear_i are one-cycle commands.
module ib_fault_esc #(
  localparam int unsigned Classes = ib_fault_pkg::Classes,
  localparam int unsigned Causes = ib_fault_pkg::Causes,
  localparam int unsigned EscW = ib_fault_pkg::EscBits,
  localparam int unsigned ThreshW = ib_fault_pkg::ThreshBits
) (
  // ---------------------------------------------------------------- clock and resets
  input  logic                             clk_i,
  input  logic                             por_rst_ni,      // power-on reset
  input  logic                             rst_ni,          // core reset
  input  logic                             core_run_i,      // 0: core in reset (a flop)
  // ---------------------------------------------------------------- arrival effects
  input  logic                             nmi_req_i,
  input  logic                             fatal_i,         // a fatal event arrived
  input  logic                             safe_req_i,      // safe state requested
  input  logic                             wdt_bite_i,      // windowed-watchdog bite
  // ---------------------------------------------------------------- registers
  input  logic                             ack_i,           // NMI_ACK written with [0] = 1
  input  logic                             sw_req_i,        // RST_REQ written with [31] = 1
  input  logic [Causes-1:0]                cause_clear_i,   // RST_REQ.CAUSE bits written 1
  input  logic [1:0]                       esc_ctrl_i,      // EscTmrEn, EscRstEn
  input  logic [EscW-1:0]                  esc_timeout_i,
  input  logic [Classes-1:0][ThreshW-1:0]  thresh_i,
  input  logic [Classes-1:0][31:0]         count_i,         // CNT_CORR, CNT_UNC, CNT_FATAL
  input  logic                             halted_i,        // core halted by debug
  // ---------------------------------------------------------------- outputs
  output logic                             fault_nmi_o,
  output logic                             esc_run_o,       // the escalation timer runs
  output logic [Causes-1:0]                cause_o,
  output logic                             rst_req_o,
  output logic                             fault_fatal_o,
  output logic                             safe_state_o
);
  import ib_fault_pkg::*;

  // ---------------------------------------------------------------------------------------------
  // NMI level and escalation timer (core reset)
  // ---------------------------------------------------------------------------------------------
  logic            esc_done_q;   // the timer escalated for the present NMI
  logic [EscW-1:0] esc_cnt_q;
  logic            esc_fire;

  assign esc_run_o = fault_nmi_o && esc_ctrl_i[EscTmrEn] && !esc_done_q;
  assign esc_fire = esc_run_o && !halted_i && !ack_i && (esc_cnt_q >= esc_timeout_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_nmi_o <= 1'b0;
    end else begin
      fault_nmi_o <= nmi_req_i || (fault_nmi_o && !ack_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      esc_cnt_q <= '0;
      esc_done_q <= 1'b0;
    end else if (!fault_nmi_o || ack_i) begin
      esc_cnt_q <= '0;
      esc_done_q <= 1'b0;
    end else if (esc_fire) begin
      esc_done_q <= 1'b1;
    end else if (esc_run_o && !halted_i) begin
      esc_cnt_q <= esc_cnt_q + EscW'(1);
    end
  end

  // Threshold compare, registered (the counters are 32 bits, the thresholds 8).
  logic [Classes-1:0] thresh_hit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      thresh_hit_q <= '0;
    end else begin
      for (int unsigned c = 0; c < Classes; c++) begin
        thresh_hit_q[c] <= (thresh_i[c] != '0) &&
                           ((count_i[c][31:ThreshW] != '0) || (count_i[c][ThreshW-1:0] >=
                                                                thresh_i[c]));
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Escalation record and outputs (power-on reset)
  // ---------------------------------------------------------------------------------------------
  logic [Causes-1:0] cause_new;
  logic              escalate;

  logic [Causes-1:0] cause_clear;

  // Every cause and the clear come from core-reset flops: masked while the core is in reset,
  // so the edge that clears those flops is the last that takes them.
  always_comb begin
    cause_new = '0;
    cause_new[CauseEscTimeout] = esc_fire;
    for (int unsigned c = 0; c < Classes; c++) begin
      cause_new[CauseThreshCorr+c] = thresh_hit_q[c];
    end
    cause_new[CauseWdtBite] = wdt_bite_i;
    cause_new[CauseSoftware] = sw_req_i;
    if (!core_run_i) cause_new = '0;
  end

  assign cause_clear = core_run_i ? cause_clear_i : '0;
  assign escalate = (cause_new != '0);

  always_ff @(posedge clk_i or negedge por_rst_ni) begin
    if (!por_rst_ni) begin
      cause_o <= '0;
      fault_fatal_o <= 1'b0;
      safe_state_o <= 1'b0;
    end else begin
      cause_o <= (cause_o & ~cause_clear) | cause_new;
      if (fatal_i) fault_fatal_o <= 1'b1;
      if (safe_req_i || escalate) safe_state_o <= 1'b1;
    end
  end

  // The reset request falls at the first edge that sees the core in reset.
  always_ff @(posedge clk_i or negedge por_rst_ni) begin
    if (!por_rst_ni) begin
      rst_req_o <= 1'b0;
    end else if (!core_run_i) begin
      rst_req_o <= 1'b0;
    end else if (escalate && esc_ctrl_i[EscRstEn]) begin
      rst_req_o <= 1'b1;
    end
  end

`ifndef SYNTHESIS
  // verilog_format: off  (keeps the assertions laid out by hand)
  a_fatal_sticky : assert property (@(posedge clk_i) disable iff (!por_rst_ni)
                                    fault_fatal_o |=> fault_fatal_o);
  a_safe_sticky : assert property (@(posedge clk_i) disable iff (!por_rst_ni)
                                   safe_state_o |=> safe_state_o);
  // The NMI stays high until acknowledged.
  a_nmi_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                fault_nmi_o && !ack_i |=> fault_nmi_o);
  // An escalation always reaches the safe state.
  a_esc_safe : assert property (@(posedge clk_i) disable iff (!por_rst_ni)
                                escalate |=> safe_state_o);
  // verilog_format: on
`endif

endmodule
