// ib_sync_pulse: pulse crossing from src_clk_i to dst_clk_i.
//
// ResetTolerant = 0: each src_pulse_i flips a source toggle; the destination synchronizes it
// and emits one dst_pulse_o per flip. Pulses at least three destination cycles apart; reset
// both domains together. Latency: two to three dst_clk_i cycles.
// ResetTolerant = 1: a four-phase request/acknowledge per pulse, so that either domain may be
// reset alone. A reset never makes a pulse; a pulse arrives at most once. Pulses that come
// while one is crossing merge into one pending pulse. The destination leaves reset unarmed
// (its request synchronizer shows a request) and emits nothing until it has seen the request
// low; the source learns of a destination reset when the synchronized armed state falls, and
// then drops the pulse it was crossing and the one pending; a pulse that comes later waits
// until the destination is armed again. A source reset withdraws a request not yet seen.
// Latency: two to three dst_clk_i cycles; the next pulse leaves after about four
// synchronizer delays.
// Handshakes: none.
module ib_sync_pulse #(
  parameter bit ResetTolerant = 1'b0
) (
  // ---------------------------------------------------------------- source domain
  input  logic src_clk_i,     // source clock
  input  logic src_rst_ni,    // source reset, asynchronous, active low
  input  logic src_pulse_i,   // one-cycle event
  // ---------------------------------------------------------------- destination domain
  input  logic dst_clk_i,     // destination clock
  input  logic dst_rst_ni,    // destination reset, asynchronous, active low
  output logic dst_pulse_o    // one-cycle event per source pulse
);
  if (!ResetTolerant) begin : g_toggle
    logic src_toggle_q;
    logic dst_toggle_sync;
    logic dst_toggle_q;

    always_ff @(posedge src_clk_i or negedge src_rst_ni) begin
      if (!src_rst_ni) begin
        src_toggle_q <= 1'b0;
      end else if (src_pulse_i) begin
        src_toggle_q <= !src_toggle_q;
      end
    end

    ib_sync_2ff #(
      .Width(1)
    ) u_sync_toggle (
      .clk_i (dst_clk_i),
      .rst_ni(dst_rst_ni),
      .d_i   (src_toggle_q),
      .q_o   (dst_toggle_sync)
    );

    always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin
      if (!dst_rst_ni) begin
        dst_toggle_q <= 1'b0;
      end else begin
        dst_toggle_q <= dst_toggle_sync;
      end
    end

    assign dst_pulse_o = dst_toggle_sync ^ dst_toggle_q;
  end else begin : g_handshake
    logic src_req_q;        // request, source domain
    logic src_pending_q;    // a pulse waits for the crossing
    logic src_ack;          // acknowledge, synchronized into the source domain
    logic src_armed;        // destination armed, synchronized into the source domain
    logic src_armed_q;      // src_armed one cycle ago
    logic src_dst_reset;    // the source learns of a destination reset
    logic src_send;
    logic dst_req;          // request, synchronized into the destination domain
    logic dst_ack_q;        // acknowledge, destination domain
    logic dst_armed_q;      // the destination has seen the request low since its reset

    // ------------------------------------------------------------- source side
    assign src_dst_reset = src_armed_q && !src_armed;
    assign src_send = (src_pulse_i || src_pending_q) && !src_req_q && !src_ack && src_armed;

    always_ff @(posedge src_clk_i or negedge src_rst_ni) begin
      if (!src_rst_ni) begin
        src_req_q <= 1'b0;
        src_armed_q <= 1'b0;
      end else begin
        src_armed_q <= src_armed;
        if (src_send) begin
          src_req_q <= 1'b1;
        end else if (src_ack || !src_armed) begin
          src_req_q <= 1'b0;
        end
      end
    end

    // The pending pulse: set by a pulse that cannot leave now, cleared when it leaves and
    // dropped, with the one crossing, when the destination was reset.
    always_ff @(posedge src_clk_i or negedge src_rst_ni) begin
      if (!src_rst_ni) begin
        src_pending_q <= 1'b0;
      end else if (src_dst_reset || src_send) begin
        src_pending_q <= 1'b0;
      end else if (src_pulse_i) begin
        src_pending_q <= 1'b1;
      end
    end

    ib_sync_2ff #(
      .Width(2)
    ) u_sync_src (
      .clk_i (src_clk_i),
      .rst_ni(src_rst_ni),
      .d_i   ({dst_ack_q, dst_armed_q}),
      .q_o   ({src_ack, src_armed})
    );

    // ------------------------------------------------------------- destination side
    // The request synchronizer leaves reset showing a request, so that only a request really
    // seen low arms the destination.
    ib_sync_2ff #(
      .Width     (1),
      .ResetValue(1'b1)
    ) u_sync_req (
      .clk_i (dst_clk_i),
      .rst_ni(dst_rst_ni),
      .d_i   (src_req_q),
      .q_o   (dst_req)
    );

    always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin
      if (!dst_rst_ni) begin
        dst_armed_q <= 1'b0;
        dst_ack_q <= 1'b0;
      end else begin
        if (!dst_req) begin
          dst_armed_q <= 1'b1;
        end
        if (dst_pulse_o) begin
          dst_ack_q <= 1'b1;
        end else if (!dst_req) begin
          dst_ack_q <= 1'b0;
        end
      end
    end

    assign dst_pulse_o = dst_req && !dst_ack_q && dst_armed_q;

`ifndef SYNTHESIS
    // verilog_format: off  (keeps the assertions laid out by hand)
    // A request is raised only towards an armed destination with no acknowledge left over.
    a_req_rise : assert property (@(posedge src_clk_i) disable iff (!src_rst_ni)
                                  $rose(src_req_q) |-> $past(src_armed && !src_ack));
    // verilog_format: on
`endif
  end

`ifndef SYNTHESIS
  // verilog_format: off  (keeps the assertions laid out by hand)
  // Toggle: source pulses three destination cycles apart arrive at least two cycles apart
  // (one cycle of synchronizer uncertainty), so back-to-back output pulses mean the spacing was
  // violated. Handshake: the acknowledge ends each pulse after one cycle.
  a_pulse_spacing : assert property (@(posedge dst_clk_i) disable iff (!dst_rst_ni)
                                     dst_pulse_o |=> !dst_pulse_o);
  // verilog_format: on
`endif

endmodule
