// ib_sync_handshake: four-phase request/acknowledge crossing of one data_t word.
//
// The source captures the word on src_valid_i && src_ready_o and raises req; the destination
// sees req through ib_sync_2ff, offers the word (dst_valid_o) and on dst_ready_i raises ack;
// the source drops req when it sees ack, the destination drops ack when it sees req low, and
// the source is ready again when it sees ack low. The word is held in a source register that
// does not change while req or ack is high, so the destination may sample it directly.
// ResetTolerant = 1 lets either domain be reset alone: the destination, after its reset, takes
// no word until it has seen the request low (dst_armed), and tells the source so; the source
// offers nothing while the destination is not armed and drops a request in flight when it
// learns of a destination reset, so a word is never delivered twice nor after a destination
// reset that it crossed (it may be lost: the source's user learns of the reset otherwise).
// After a source reset a word in flight may still be delivered, or be withdrawn.
// Latency: about two dst cycles to dst_valid_o; a new word every ~4 synchronizer delays.
// Handshakes: valid/ready on both sides. ResetTolerant = 0: reset both domains together.
module ib_sync_handshake #(
  parameter type data_t = logic [31:0],
  parameter bit  ResetTolerant = 1'b0
) (
  // ---------------------------------------------------------------- source domain
  input  logic  src_clk_i,     // source clock
  input  logic  src_rst_ni,    // source reset, asynchronous, active low
  input  logic  src_valid_i,   // word offered
  output logic  src_ready_o,   // word taken (no crossing in progress)
  input  data_t src_data_i,    // word
  // ---------------------------------------------------------------- destination domain
  input  logic  dst_clk_i,     // destination clock
  input  logic  dst_rst_ni,    // destination reset, asynchronous, active low
  output logic  dst_valid_o,   // word available
  input  logic  dst_ready_i,   // word consumed
  output data_t dst_data_o     // word, stable while dst_valid_o
);
  logic  src_req_q;    // request, source domain
  logic  src_ack;      // acknowledge synchronized into the source domain
  data_t src_data_q;   // word held for the crossing
  logic  dst_req;      // request synchronized into the destination domain
  logic  dst_ack_q;    // acknowledge, destination domain
  logic  dst_armed;    // the destination has seen the request low since its reset
  logic  src_armed;    // dst_armed synchronized into the source domain

  // ---------------------------------------------------------------- source side
  assign src_ready_o = !src_req_q && !src_ack && src_armed;

  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) begin
      src_req_q <= 1'b0;
    end else if (src_valid_i && src_ready_o) begin
      src_req_q <= 1'b1;
    end else if (src_ack || !src_armed) begin
      src_req_q <= 1'b0;
    end
  end

  always_ff @(posedge src_clk_i) begin
    if (src_valid_i && src_ready_o) begin
      src_data_q <= src_data_i;
    end
  end

  ib_sync_2ff #(
    .Width(1)
  ) u_sync_ack (
    .clk_i (src_clk_i),
    .rst_ni(src_rst_ni),
    .d_i   (dst_ack_q),
    .q_o   (src_ack)
  );

  // ---------------------------------------------------------------- destination side
  // Reset tolerant: the request synchronizer leaves reset showing a request, so that only a
  // request really seen low arms the destination.
  ib_sync_2ff #(
    .Width     (1),
    .ResetValue(ResetTolerant)
  ) u_sync_req (
    .clk_i (dst_clk_i),
    .rst_ni(dst_rst_ni),
    .d_i   (src_req_q),
    .q_o   (dst_req)
  );

  if (ResetTolerant) begin : g_armed
    logic dst_armed_q;
    always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin
      if (!dst_rst_ni) begin
        dst_armed_q <= 1'b0;
      end else if (!dst_req) begin
        dst_armed_q <= 1'b1;
      end
    end
    assign dst_armed = dst_armed_q;
    ib_sync_2ff #(
      .Width(1)
    ) u_sync_armed (
      .clk_i (src_clk_i),
      .rst_ni(src_rst_ni),
      .d_i   (dst_armed_q),
      .q_o   (src_armed)
    );
  end else begin : g_not_armed
    assign dst_armed = 1'b1;
    assign src_armed = 1'b1;
  end

  assign dst_valid_o = dst_req && !dst_ack_q && dst_armed;
  assign dst_data_o = src_data_q;

  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin
    if (!dst_rst_ni) begin
      dst_ack_q <= 1'b0;
    end else if (dst_valid_o && dst_ready_i) begin
      dst_ack_q <= 1'b1;
    end else if (!dst_req) begin
      dst_ack_q <= 1'b0;
    end
  end

`ifndef SYNTHESIS
  // verilog_format: off  (keeps the assertions laid out by hand)
  // The held word never changes while a crossing is in progress.
  a_src_data_held : assert property (@(posedge src_clk_i) disable iff (!src_rst_ni)
                                     src_req_q |=> $stable(src_data_q));
  // The source keeps an offered word until it is taken (or, when reset tolerant, until it
  // learns that the destination was reset).
  a_src_valid_held : assert property (@(posedge src_clk_i) disable iff (!src_rst_ni)
                                      src_valid_i && !src_ready_o && src_armed |=>
                                      src_valid_i || !src_armed);
  a_src_data_stable : assert property (@(posedge src_clk_i) disable iff (!src_rst_ni)
                                       src_valid_i && !src_ready_o && src_armed |=>
                                       $stable(src_data_i) || !src_armed);
  // The destination offer is held, with stable data, until it is taken (or, when reset
  // tolerant, until a source reset withdraws the request).
  a_dst_valid_held : assert property (@(posedge dst_clk_i) disable iff (!dst_rst_ni)
                                      dst_valid_o && !dst_ready_i |=>
                                      dst_valid_o || (ResetTolerant && !dst_req));
  a_dst_data_stable : assert property (@(posedge dst_clk_i) disable iff (!dst_rst_ni)
                                       dst_valid_o && !dst_ready_i |=>
                                       $stable(dst_data_o) || (ResetTolerant && !dst_req));
  // verilog_format: on
`endif

endmodule
