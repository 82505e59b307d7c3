// ib_axi_slave_rd: read path of the AXI4 slave into the TCMs.
//
// AR commands wait in a two-entry FIFO for the burst generator (ib_axi_burst). A beat inside
// a TCM becomes one TCM read request of the 8-byte block (byte enables = the beat's active
// lanes, so only the words it needs are read and checked; a 32-bit bus uses the half
// selected by address bit 2); a DECERR or SLVERR beat needs no request. Every beat leaves a
// record (ID, last, class, half) in a five-entry FIFO; TCM data returns into a fall-through
// FIFO of the same depth, which cannot overflow because every response belongs to a held
// record. Records leave in order: a TCM beat with its data (ecc_err: SLVERR), an error beat
// with zero data, into a two-entry R FIFO. TCM requests of the path go to one TCM at a time:
// a switch waits until every response of the other is back.
// Throughput: one R beat a cycle while the TCM grants and RREADY is high. Latency: AR to the
// TCM request one cycle, TCM response to RVALID one cycle.
// Handshakes: AXI valid/ready (ARREADY, RVALID from registers); TCM request valid/ready, held
// stable while waiting; TCM responses without ready.
module ib_axi_slave_rd #(
  parameter ib_pkg::ib_cfg_t Cfg = ib_pkg::IbCfgFtl,
  parameter type             wide_req_t = ib_if_pkg::ib_tcm_wide_req_t,
  parameter type             wide_rsp_t = ib_if_pkg::ib_tcm_wide_rsp_t,
  localparam int unsigned    IdW = Cfg.AxiIdWidth,
  localparam int unsigned    DataW = Cfg.AxiDataWidth,
  localparam int unsigned    StrbW = Cfg.AxiDataWidth / 8
) (
  // ---------------------------------------------------------------- clock and reset
  input  logic             clk_i,          // core clock
  input  logic             rst_ni,         // asynchronous reset, active low
  // ---------------------------------------------------------------- AXI AR channel
  input  logic             ar_valid_i,
  output logic             ar_ready_o,
  input  logic [IdW-1:0]   ar_id_i,
  input  logic [31:0]      ar_addr_i,
  input  logic [7:0]       ar_len_i,
  input  logic [2:0]       ar_size_i,
  input  logic [1:0]       ar_burst_i,
  // ---------------------------------------------------------------- AXI R channel
  output logic             r_valid_o,
  input  logic             r_ready_i,
  output logic [IdW-1:0]   r_id_o,
  output logic [DataW-1:0] r_data_o,
  output logic [1:0]       r_resp_o,
  output logic             r_last_o,
  // ---------------------------------------------------------------- TCM request
  output logic             req_valid_o,
  output logic             req_itcm_o,     // target: ITCM (else DTCM)
  output wide_req_t        req_o,
  input  logic             req_ready_i,    // from the target TCM port
  // ---------------------------------------------------------------- TCM response
  input  logic             rsp_valid_i,    // response of this path's oldest TCM request
  input  wide_rsp_t        rsp_i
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
  } ar_cmd_t;

  typedef struct packed {
    logic [IdW-1:0] id;
    logic           last;
    logic           needs_tcm;   // completes with TCM data
    logic           upper;       // 32-bit bus: the beat is the upper word of the block
    logic [1:0]     resp;        // class of the beat without the TCM result
  } rd_record_t;

  typedef struct packed {
    logic [63:0] data;
    logic        ecc_err;
  } rd_data_t;

  typedef struct packed {
    logic [IdW-1:0]   id;
    logic [DataW-1:0] data;
    logic [1:0]       resp;
    logic             last;
  } r_entry_t;

  // ---------------------------------------------------------------- AR FIFO and bursts
  ar_cmd_t          ar_cmd;
  logic             cmd_valid;
  logic             cmd_ready;
  ar_cmd_t          cmd;
  logic             beat_valid;
  logic             beat_ready;
  logic [IdW-1:0]   beat_id;
  logic [31:0]      beat_addr;
  logic [StrbW-1:0] beat_lanes;
  logic             beat_last;
  axi_beat_kind_e   beat_kind;

  assign ar_cmd = '{
      id: ar_id_i,
      addr: ar_addr_i,
      len: ar_len_i,
      size: ar_size_i,
      burst: ar_burst_i
    };

  ib_fifo #(
    .data_t     (ar_cmd_t),
    .Depth      (2),
    .FallThrough(1'b1)
  ) u_ar_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (ar_valid_i),
    .in_ready_o (ar_ready_o),
    .in_data_i  (ar_cmd),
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

  // ---------------------------------------------------------------- issue
  logic                       needs_tcm;
  logic                       beat_itcm;
  logic                       switch_ok;    // no response of the other TCM outstanding
  logic                       record_ready;
  logic                       issue;
  logic                       req_done;
  logic [OutstandingBits-1:0] outstanding_q;
  logic                       target_itcm_q;
  rd_record_t                 record_in;

  logic beat_offset_unused;   // the byte offset inside a word is in beat_lanes
  assign beat_offset_unused = ^beat_addr[1:0];

  assign needs_tcm = beat_kind == BEAT_ITCM || beat_kind == BEAT_DTCM;
  assign beat_itcm = beat_kind == BEAT_ITCM;
  assign switch_ok = (outstanding_q == '0) || (target_itcm_q == beat_itcm);

  assign req_valid_o = beat_valid && record_ready && needs_tcm && switch_ok;
  assign req_itcm_o = beat_itcm;
  assign req_done = req_valid_o && req_ready_i;
  assign issue = beat_valid && record_ready && (!needs_tcm || (switch_ok && req_ready_i));
  assign beat_ready = issue;

  always_comb begin
    req_o = '0;
    req_o.addr = {beat_addr[31:3], 3'b000};
    req_o.we = 1'b0;
    if (StrbW == 8) begin
      req_o.be = 8'(beat_lanes);
    end else begin
      req_o.be = beat_addr[2] ? {4'(beat_lanes), 4'h0} : {4'h0, 4'(beat_lanes)};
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
    record_in.upper = beat_addr[2];
    unique case (beat_kind)
      BEAT_DECERR: record_in.resp = AXI_RESP_DECERR;
      BEAT_SLVERR: record_in.resp = AXI_RESP_SLVERR;
      default:     record_in.resp = AXI_RESP_OKAY;
    endcase
  end

  // ---------------------------------------------------------------- records and data
  logic       record_valid;
  logic       record_pop;
  rd_record_t record;
  rd_data_t   data_in;
  logic       data_valid;
  logic       data_ready;
  logic       data_pop;
  rd_data_t   data;

  ib_fifo #(
    .data_t     (rd_record_t),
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

  assign data_in = '{data: rsp_i.rdata, ecc_err: rsp_i.ecc_err};

  // Every TCM response belongs to a record still held, so this FIFO never overflows.
  ib_fifo #(
    .data_t     (rd_data_t),
    .Depth      (RecordDepth),
    .FallThrough(1'b1)
  ) u_data_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (rsp_valid_i),
    .in_ready_o (data_ready),
    .in_data_i  (data_in),
    .out_valid_o(data_valid),
    .out_ready_i(data_pop),
    .out_data_o (data),
    .count_o    ()
  );

  // ---------------------------------------------------------------- completion and R
  logic     r_ready;
  r_entry_t r_in;
  r_entry_t r_out;

  assign record_pop = record_valid && (!record.needs_tcm || data_valid) && r_ready;
  assign data_pop = record_pop && record.needs_tcm;

  always_comb begin
    r_in.id = record.id;
    r_in.last = record.last;
    r_in.resp = record.resp;
    r_in.data = '0;
    if (record.needs_tcm) begin
      r_in.resp = data.ecc_err ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      if (StrbW == 8) begin
        r_in.data = DataW'(data.data);
      end else begin
        r_in.data = DataW'(record.upper ? data.data[63:32] : data.data[31:0]);
      end
    end
  end

  ib_fifo #(
    .data_t     (r_entry_t),
    .Depth      (2),
    .FallThrough(1'b0)
  ) u_r_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (record_pop),
    .in_ready_o (r_ready),
    .in_data_i  (r_in),
    .out_valid_o(r_valid_o),
    .out_ready_i(r_ready_i),
    .out_data_o (r_out),
    .count_o    ()
  );

  // The control fields are zero while RVALID is low, so they are known from reset.
  assign r_id_o = r_valid_o ? r_out.id : '0;
  assign r_data_o = r_out.data;
  assign r_resp_o = r_valid_o ? r_out.resp : AXI_RESP_OKAY;
  assign r_last_o = r_valid_o && r_out.last;

`ifndef SYNTHESIS
  logic req_wait;   // TCM request offered and not taken
  logic [$bits(req_o):0] req_fields;

  assign req_wait = req_valid_o && !req_ready_i;
  assign req_fields = {req_itcm_o, req_o};

  a_data_fifo_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_i |-> data_ready);
  a_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_i |-> outstanding_q != '0);
  a_req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_wait |=> req_valid_o);
  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_wait |=> $stable(req_fields));
`endif

endmodule
