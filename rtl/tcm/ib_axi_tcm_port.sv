// ib_axi_tcm_port: the AXI-side request port of one TCM, shared by the slave's read and write
// paths.
//
// Round robin between the read and the write path when both request; a path that is offered
// and not taken keeps its turn. Taken requests enter a two-entry request FIFO whose head is
// the TCM request (from registers, stable until granted). The paths see only the FIFO's
// registered "not full", never the TCM's grant: the grant (from the TCM's registers and the
// other requests, not from the core's request) ends in the FIFO's read pointer and count, so
// the paths' state keeps off the TCM arbitration's path. A second FIFO remembers, per
// request taken, the path it came from, and routes each TCM response (in request order) back
// to that path; a request is taken only while both FIFOs have room.
// Latency: a request taken in one cycle is offered to the TCM in the next; responses pass
// through. Throughput: one request a cycle while the TCM grants one a cycle.
// Handshakes: valid/ready on both request sides (ready from registers); TCM request
// valid/ready; responses without ready.
module ib_axi_tcm_port #(
  parameter type wide_req_t = ib_if_pkg::ib_tcm_wide_req_t
) (
  // ---------------------------------------------------------------- clock and reset
  input  logic      clk_i,            // core clock
  input  logic      rst_ni,           // asynchronous reset, active low
  // ---------------------------------------------------------------- read path
  input  logic      rd_valid_i,
  input  wide_req_t rd_req_i,
  output logic      rd_ready_o,
  output logic      rd_rsp_valid_o,   // the TCM response is the read path's
  // ---------------------------------------------------------------- write path
  input  logic      wr_valid_i,
  input  wide_req_t wr_req_i,
  output logic      wr_ready_o,
  output logic      wr_rsp_valid_o,   // the TCM response is the write path's
  // ---------------------------------------------------------------- TCM AXI-side port
  output logic      tcm_valid_o,
  output wide_req_t tcm_req_o,
  input  logic      tcm_ready_i,
  input  logic      tcm_rsp_valid_i
);
  // Requests taken and not yet answered: two in the request FIFO and two granted (the TCM's
  // AXI-side response comes two cycles after the grant).
  localparam int unsigned ReqDepth = 2;
  localparam int unsigned TagDepth = ReqDepth + 2;

  logic        hold_q;        // last cycle's offer was not taken: keep its path
  logic        sel_rd_q;      // path of that offer
  logic        prio_rd_q;     // round robin: the read path goes first on a tie
  logic        sel_rd;
  logic        req_room;      // the request FIFO is not full (registered)
  logic        tag_room;      // the tag FIFO is not full (registered)
  logic        offered;
  logic        taken;
  logic        tag_valid;
  logic        tag_rd;
  wide_req_t   req_in;

  always_comb begin
    if (hold_q) begin
      sel_rd = sel_rd_q;
    end else if (rd_valid_i && wr_valid_i) begin
      sel_rd = prio_rd_q;
    end else begin
      sel_rd = rd_valid_i;
    end
  end

  assign offered = rd_valid_i || wr_valid_i;
  assign taken = offered && req_room && tag_room;
  assign rd_ready_o = sel_rd && req_room && tag_room;
  assign wr_ready_o = !sel_rd && req_room && tag_room;
  assign req_in = sel_rd ? rd_req_i : wr_req_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
      sel_rd_q <= 1'b0;
      prio_rd_q <= 1'b1;
    end else begin
      hold_q <= offered && !taken;
      sel_rd_q <= sel_rd;
      if (taken) begin
        prio_rd_q <= !sel_rd;
      end
    end
  end

  ib_fifo #(
    .data_t     (wide_req_t),
    .Depth      (ReqDepth),
    .FallThrough(1'b0)
  ) u_req_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (taken),
    .in_ready_o (req_room),
    .in_data_i  (req_in),
    .out_valid_o(tcm_valid_o),
    .out_ready_i(tcm_ready_i),
    .out_data_o (tcm_req_o),
    .count_o    ()
  );

  ib_fifo #(
    .data_t     (logic),
    .Depth      (TagDepth),
    .FallThrough(1'b0)
  ) u_tag_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (taken),
    .in_ready_o (tag_room),
    .in_data_i  (sel_rd),
    .out_valid_o(tag_valid),
    .out_ready_i(tcm_rsp_valid_i),
    .out_data_o (tag_rd),
    .count_o    ()
  );

  assign rd_rsp_valid_o = tcm_rsp_valid_i && tag_rd;
  assign wr_rsp_valid_o = tcm_rsp_valid_i && !tag_rd;

`ifndef SYNTHESIS
  logic tcm_wait;     // request offered to the TCM and not taken
  logic path_wait;    // a path offered and not taken

  assign tcm_wait = tcm_valid_o && !tcm_ready_i;
  assign path_wait = offered && !taken;

  a_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tcm_rsp_valid_i |-> tag_valid);
  a_sel_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      taken |-> (sel_rd ? rd_valid_i : wr_valid_i));
  a_path_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) path_wait |=> sel_rd == $past(sel_rd));
  a_req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tcm_wait |=> tcm_valid_o);
  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tcm_wait |=> $stable(tcm_req_o));
  // Every request in the request FIFO has its tag.
  a_tag_for_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tcm_valid_o |-> tag_valid);
`endif

endmodule
