// ib_axi_slave_wr: write path of the AXI4 slave into the TCMs.
//
// AW commands wait in a two-entry FIFO for the burst generator (ib_axi_burst); W beats enter a
// skid buffer. Each W beat is paired with the next generated beat address: a beat inside a
// TCM becomes one TCM write request (8-byte block address, byte enables = strobes masked by
// the beat's active lanes; a 32-bit bus uses the half of the block selected by address bit
// 2); a DECERR or SLVERR beat is consumed without a request. Every consumed beat leaves a
// record (ID, last, response class) in a five-entry FIFO; records leave in order, a TCM beat
// together with its TCM response (ecc_err: SLVERR). The worst response of a burst (DECERR
// over SLVERR over OKAY) goes to the B FIFO with the last beat's record. TCM requests of the
// path go to one TCM at a time: a switch waits until every response of the other is back, so
// responses return in request order whatever the TCM latency.
// Throughput: one W beat a cycle while the TCM grants. Latency: a beat's TCM request the cycle
// after its AW and W handshakes; the last beat's TCM response to BVALID one cycle.
// Handshakes: AXI valid/ready (AWREADY, WREADY, BVALID from registers); TCM request
// valid/ready, held stable while waiting; TCM responses without ready.
module ib_axi_slave_wr #(
  parameter ib_pkg::ib_cfg_t Cfg = ib_pkg::IbCfgFtl,
  parameter type             wide_req_t = ib_if_pkg::ib_tcm_wide_req_t,
  localparam int unsigned    IdW = Cfg.AxiIdWidth,
  localparam int unsigned    DataW = Cfg.AxiDataWidth,
  localparam int unsigned    StrbW = Cfg.AxiDataWidth / 8
) (
  // ---------------------------------------------------------------- clock and reset
  input  logic             clk_i,          // core clock
  input  logic             rst_ni,         // asynchronous reset, active low
  // ---------------------------------------------------------------- AXI AW channel
  input  logic             aw_valid_i,
  output logic             aw_ready_o,
  input  logic [IdW-1:0]   aw_id_i,
  input  logic [31:0]      aw_addr_i,
  input  logic [7:0]       aw_len_i,
  input  logic [2:0]       aw_size_i,
  input  logic [1:0]       aw_burst_i,
  // ---------------------------------------------------------------- AXI W channel
  input  logic             w_valid_i,
  output logic             w_ready_o,
  input  logic [DataW-1:0] w_data_i,
  input  logic [StrbW-1:0] w_strb_i,
  input  logic             w_last_i,
  // ---------------------------------------------------------------- AXI B channel
  output logic             b_valid_o,
  input  logic             b_ready_i,
  output logic [IdW-1:0]   b_id_o,
  output logic [1:0]       b_resp_o,
  // ---------------------------------------------------------------- TCM request
  output logic             req_valid_o,
  output logic             req_itcm_o,     // target: ITCM (else DTCM)
  output wide_req_t        req_o,
  input  logic             req_ready_i,    // from the target TCM port
  // ---------------------------------------------------------------- TCM response
  input  logic             rsp_valid_i,    // response of this path's oldest TCM request
  input  logic             rsp_ecc_err_i   // failed read-modify-write: SLVERR
);
  import ib_if_pkg::*;
  import ib_axi_slave_pkg::*;

  localparam int unsigned RecordDepth = 5;  // beats between issue and completion
  localparam int unsigned OutstandingBits = $clog2(RecordDepth + 1);

  typedef struct packed {
    logic [IdW-1:0] id;
    logic [31:0]    addr;
    logic [7:0]     len;
    logic [2:0]     size;
    logic [1:0]     burst;
  } aw_cmd_t;

  typedef struct packed {
    logic [DataW-1:0] data;
    logic [StrbW-1:0] strb;
    logic             last;   // checked against the burst length only
  } w_beat_t;

  typedef struct packed {
    logic [IdW-1:0] id;
    logic           last;
    logic           needs_tcm;   // completes with a TCM response
    logic [1:0]     resp;        // class of the beat without the TCM result
  } wr_record_t;

  typedef struct packed {
    logic [IdW-1:0] id;
    logic [1:0]     resp;
  } b_entry_t;

  // ---------------------------------------------------------------- AW FIFO and bursts
  aw_cmd_t        aw_cmd;
  logic           cmd_valid;
  logic           cmd_ready;
  aw_cmd_t        cmd;
  logic           beat_valid;
  logic           beat_ready;
  logic [IdW-1:0] beat_id;
  logic [31:0]    beat_addr;
  logic [StrbW-1:0] beat_lanes;
  logic           beat_last;
  axi_beat_kind_e beat_kind;

  assign aw_cmd = '{
      id: aw_id_i,
      addr: aw_addr_i,
      len: aw_len_i,
      size: aw_size_i,
      burst: aw_burst_i
    };

  ib_fifo #(
    .data_t     (aw_cmd_t),
    .Depth      (2),
    .FallThrough(1'b1)
  ) u_aw_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (aw_valid_i),
    .in_ready_o (aw_ready_o),
    .in_data_i  (aw_cmd),
    .out_valid_o(cmd_valid),
    .out_ready_i(cmd_ready),
    .out_data_o (cmd),
    .count_o    ()
  );

  ib_axi_burst #(
    .Cfg(Cfg)
  ) u_burst (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .cmd_valid_i (cmd_valid),
    .cmd_ready_o (cmd_ready),
    .cmd_id_i    (cmd.id),
    .cmd_addr_i  (cmd.addr),
    .cmd_len_i   (cmd.len),
    .cmd_size_i  (cmd.size),
    .cmd_burst_i (cmd.burst),
    .beat_valid_o(beat_valid),
    .beat_ready_i(beat_ready),
    .beat_id_o   (beat_id),
    .beat_addr_o (beat_addr),
    .beat_lanes_o(beat_lanes),
    .beat_last_o (beat_last),
    .beat_kind_o (beat_kind)
  );

  // ---------------------------------------------------------------- W skid buffer
  w_beat_t w_in;
  logic    w_valid;
  logic    w_ready;
  w_beat_t w_beat;

  assign w_in = '{data: w_data_i, strb: w_strb_i, last: w_last_i};

  ib_skid_buffer #(
    .data_t(w_beat_t)
  ) u_w_skid (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (w_valid_i),
    .in_ready_o (w_ready_o),
    .in_data_i  (w_in),
    .out_valid_o(w_valid),
    .out_ready_i(w_ready),
    .out_data_o (w_beat)
  );

  // ---------------------------------------------------------------- issue
  logic                       needs_tcm;
  logic                       beat_itcm;
  logic                       switch_ok;    // no response of the other TCM outstanding
  logic                       record_ready;
  logic                       issue;
  logic                       req_done;
  logic [OutstandingBits-1:0] outstanding_q;
  logic                       target_itcm_q;
  logic [StrbW-1:0]           strobes;
  wr_record_t                 record_in;

  logic beat_offset_unused;   // the byte offset inside a word is in beat_lanes
  assign beat_offset_unused = ^beat_addr[1:0];

  assign needs_tcm = beat_kind == BEAT_ITCM || beat_kind == BEAT_DTCM;
  assign beat_itcm = beat_kind == BEAT_ITCM;
  assign switch_ok = (outstanding_q == '0) || (target_itcm_q == beat_itcm);

  assign req_valid_o = beat_valid && w_valid && record_ready && needs_tcm && switch_ok;
  assign req_itcm_o = beat_itcm;
  assign req_done = req_valid_o && req_ready_i;
  assign issue = beat_valid && w_valid && record_ready &&
                 (!needs_tcm || (switch_ok && req_ready_i));
  assign beat_ready = issue;
  assign w_ready = issue;

  assign strobes = w_beat.strb & beat_lanes;

  always_comb begin
    req_o = '0;
    req_o.addr = {beat_addr[31:3], 3'b000};
    req_o.we = 1'b1;
    if (StrbW == 8) begin
      req_o.be = 8'(strobes);
      req_o.wdata = 64'(w_beat.data);
    end else begin
      req_o.be = beat_addr[2] ? {4'(strobes), 4'h0} : {4'h0, 4'(strobes)};
      req_o.wdata = {2{32'(w_beat.data)}};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      target_itcm_q <= 1'b0;
    end else begin
      outstanding_q <= outstanding_q + OutstandingBits'(req_done) - OutstandingBits'(rsp_valid_i);
      if (req_done) begin
        target_itcm_q <= beat_itcm;
      end
    end
  end

  always_comb begin
    record_in.id = beat_id;
    record_in.last = beat_last;
    record_in.needs_tcm = needs_tcm;
    unique case (beat_kind)
      BEAT_DECERR: record_in.resp = AXI_RESP_DECERR;
      BEAT_SLVERR: record_in.resp = AXI_RESP_SLVERR;
      default:     record_in.resp = AXI_RESP_OKAY;
    endcase
  end

  // ---------------------------------------------------------------- records and responses
  logic       record_valid;
  logic       record_pop;
  wr_record_t record;
  logic       rsp_valid;
  logic       rsp_ecc_err;
  logic       rsp_pop;
  logic       rsp_ready;

  ib_fifo #(
    .data_t     (wr_record_t),
    .Depth      (RecordDepth),
    .FallThrough(1'b0)
  ) u_record_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (issue),
    .in_ready_o (record_ready),
    .in_data_i  (record_in),
    .out_valid_o(record_valid),
    .out_ready_i(record_pop),
    .out_data_o (record),
    .count_o    ()
  );

  // Every TCM response belongs to a record still held, so this FIFO never overflows.
  ib_fifo #(
    .data_t     (logic),
    .Depth      (RecordDepth),
    .FallThrough(1'b1)
  ) u_rsp_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (rsp_valid_i),
    .in_ready_o (rsp_ready),
    .in_data_i  (rsp_ecc_err_i),
    .out_valid_o(rsp_valid),
    .out_ready_i(rsp_pop),
    .out_data_o (rsp_ecc_err),
    .count_o    ()
  );

  // ---------------------------------------------------------------- completion and B
  logic     b_push;
  logic     b_ready;
  b_entry_t b_in;
  b_entry_t b_out;
  logic [1:0] beat_resp;
  logic [1:0] burst_resp_q;   // worst response of the burst's earlier beats
  logic [1:0] burst_resp;

  assign beat_resp = (record.needs_tcm && rsp_ecc_err) ? AXI_RESP_SLVERR : record.resp;
  // DECERR (3) over SLVERR (2) over OKAY (0): the larger code wins.
  assign burst_resp = (beat_resp > burst_resp_q) ? beat_resp : burst_resp_q;

  assign record_pop = record_valid && (!record.needs_tcm || rsp_valid) &&
                      (!record.last || b_ready);
  assign rsp_pop = record_pop && record.needs_tcm;
  assign b_push = record_pop && record.last;
  assign b_in = '{id: record.id, resp: burst_resp};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_resp_q <= AXI_RESP_OKAY;
    end else if (record_pop) begin
      burst_resp_q <= record.last ? AXI_RESP_OKAY : burst_resp;
    end
  end

  ib_fifo #(
    .data_t     (b_entry_t),
    .Depth      (2),
    .FallThrough(1'b0)
  ) u_b_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (b_push),
    .in_ready_o (b_ready),
    .in_data_i  (b_in),
    .out_valid_o(b_valid_o),
    .out_ready_i(b_ready_i),
    .out_data_o (b_out),
    .count_o    ()
  );

  // Zero while BVALID is low, so the response fields are known from reset.
  assign b_id_o = b_valid_o ? b_out.id : '0;
  assign b_resp_o = b_valid_o ? b_out.resp : AXI_RESP_OKAY;

`ifndef SYNTHESIS
  logic req_wait;   // TCM request offered and not taken
  logic [$bits(req_o):0] req_fields;

  assign req_wait = req_valid_o && !req_ready_i;
  assign req_fields = {req_itcm_o, req_o};

  a_rsp_fifo_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_i |-> rsp_ready);
  a_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_i |-> outstanding_q != '0);
  // The master's WLAST marks the beat the burst length makes last (AXI4 write data rule);
  // the path itself counts beats and does not use WLAST.
  a_wlast_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> w_beat.last == beat_last);
  a_req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_wait |=> req_valid_o);
  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_wait |=> $stable(req_fields));
`endif

endmodule
