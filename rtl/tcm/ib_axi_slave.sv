// ib_axi_slave: AXI4 slave into the ITCM and the DTCM (Cfg.AxiDataWidth 64 or 32 bits).
//
// A write path (ib_axi_slave_wr) and a read path (ib_axi_slave_rd) run in parallel; each turns
// bursts (INCR and WRAP of 2, 4, 8 or 16 beats, narrow and unaligned beats, byte strobes) into
// one 64-bit TCM request per beat, in order, and answers in order (so in order per ID). Each
// TCM's AXI-side port is shared by both paths (ib_axi_tcm_port, round robin). Responses: OKAY;
// SLVERR for a double-bit error in a word a beat reads or partly writes; DECERR for a beat
// outside both TCMs (no access; a write burst still takes every W beat and gets one B, a read
// gets len+1 R beats); SLVERR for every beat of a FIXED burst, a reserved burst type, an
// illegal WRAP or a size above the bus width. A burst's B carries its worst beat (DECERR over
// SLVERR over OKAY). AxLOCK, AxCACHE, AxPROT and AxQOS are ignored (an exclusive access is
// done as a normal one and answered OKAY, as the AXI4 specification allows).
// Throughput: one W beat and one R beat a cycle while the TCMs grant.
// Latency (TCM granting at once): a beat's TCM request two cycles after its AW/W (or AR)
// handshake (the TCM port's request FIFO); BVALID five cycles after the last W handshake,
// RVALID five after AR's (the TCM registers its AXI-side response after the correction).
// Handshakes: AXI4 valid/ready on all five channels, every ready and valid output from a
// register; TCM ports valid/ready (requests held stable while waiting), responses in order.
module ib_axi_slave #(
  parameter ib_pkg::ib_cfg_t Cfg = ib_pkg::IbCfgFtl,
  parameter type             axi_req_t = ib_axi_slave_pkg::ib_saxi_req_t,
  parameter type             axi_rsp_t = ib_axi_slave_pkg::ib_saxi_rsp_t,
  parameter type             wide_req_t = ib_if_pkg::ib_tcm_wide_req_t,
  parameter type             wide_rsp_t = ib_if_pkg::ib_tcm_wide_rsp_t
) (
  // ---------------------------------------------------------------- clock and reset
  input  logic      clk_i,             // core clock
  input  logic      rst_ni,            // asynchronous reset, active low
  // ---------------------------------------------------------------- AXI4 slave port
  input  axi_req_t  axi_req_i,
  output axi_rsp_t  axi_rsp_o,
  // ---------------------------------------------------------------- ITCM AXI-side port
  output logic      itcm_req_valid_o,
  output wide_req_t itcm_req_o,
  input  logic      itcm_req_ready_i,
  input  logic      itcm_rsp_valid_i,
  input  wide_rsp_t itcm_rsp_i,
  // ---------------------------------------------------------------- DTCM AXI-side port
  output logic      dtcm_req_valid_o,
  output wide_req_t dtcm_req_o,
  input  logic      dtcm_req_ready_i,
  input  logic      dtcm_rsp_valid_i,
  input  wide_rsp_t dtcm_rsp_i
);
  localparam int unsigned IdW = Cfg.AxiIdWidth;
  localparam int unsigned DataW = Cfg.AxiDataWidth;
  localparam int unsigned ReqDataW = $bits(axi_req_i.w.data);  // widths of the bundle types
  localparam int unsigned ReqIdW = $bits(axi_req_i.aw.id);

  if (DataW != 64 && DataW != 32) begin : g_bad_data_width
    $fatal(1, "ib_axi_slave: Cfg.AxiDataWidth must be 32 or 64, is %0d", DataW);
  end
  if (ReqDataW != DataW) begin : g_bad_req_type
    $fatal(1, "ib_axi_slave: axi_req_t has %0d data bits, Cfg %0d", ReqDataW, DataW);
  end
  if (ReqIdW != IdW) begin : g_bad_id_type
    $fatal(1, "ib_axi_slave: axi_req_t has %0d ID bits, Cfg %0d", ReqIdW, IdW);
  end

  // ---------------------------------------------------------------- write path
  logic      wr_req_valid;
  logic      wr_req_itcm;
  wide_req_t wr_req;
  logic      wr_req_ready;
  logic      wr_rsp_valid;
  logic      wr_rsp_ecc_err;
  logic      itcm_wr_ready;
  logic      dtcm_wr_ready;
  logic      itcm_wr_rsp_valid;
  logic      dtcm_wr_rsp_valid;

  ib_axi_slave_wr #(
    .Cfg       (Cfg),
    .wide_req_t(wide_req_t)
  ) u_wr (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .aw_valid_i   (axi_req_i.aw_valid),
    .aw_ready_o   (axi_rsp_o.aw_ready),
    .aw_id_i      (axi_req_i.aw.id),
    .aw_addr_i    (axi_req_i.aw.addr),
    .aw_len_i     (axi_req_i.aw.len),
    .aw_size_i    (axi_req_i.aw.size),
    .aw_burst_i   (axi_req_i.aw.burst),
    .w_valid_i    (axi_req_i.w_valid),
    .w_ready_o    (axi_rsp_o.w_ready),
    .w_data_i     (axi_req_i.w.data),
    .w_strb_i     (axi_req_i.w.strb),
    .w_last_i     (axi_req_i.w.last),
    .b_valid_o    (axi_rsp_o.b_valid),
    .b_ready_i    (axi_req_i.b_ready),
    .b_id_o       (axi_rsp_o.b.id),
    .b_resp_o     (axi_rsp_o.b.resp),
    .req_valid_o  (wr_req_valid),
    .req_itcm_o   (wr_req_itcm),
    .req_o        (wr_req),
    .req_ready_i  (wr_req_ready),
    .rsp_valid_i  (wr_rsp_valid),
    .rsp_ecc_err_i(wr_rsp_ecc_err)
  );

  // ---------------------------------------------------------------- read path
  logic      rd_req_valid;
  logic      rd_req_itcm;
  wide_req_t rd_req;
  logic      rd_req_ready;
  logic      rd_rsp_valid;
  wide_rsp_t rd_rsp;
  logic      itcm_rd_ready;
  logic      dtcm_rd_ready;
  logic      itcm_rd_rsp_valid;
  logic      dtcm_rd_rsp_valid;

  ib_axi_slave_rd #(
    .Cfg       (Cfg),
    .wide_req_t(wide_req_t),
    .wide_rsp_t(wide_rsp_t)
  ) u_rd (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .ar_valid_i (axi_req_i.ar_valid),
    .ar_ready_o (axi_rsp_o.ar_ready),
    .ar_id_i    (axi_req_i.ar.id),
    .ar_addr_i  (axi_req_i.ar.addr),
    .ar_len_i   (axi_req_i.ar.len),
    .ar_size_i  (axi_req_i.ar.size),
    .ar_burst_i (axi_req_i.ar.burst),
    .r_valid_o  (axi_rsp_o.r_valid),
    .r_ready_i  (axi_req_i.r_ready),
    .r_id_o     (axi_rsp_o.r.id),
    .r_data_o   (axi_rsp_o.r.data),
    .r_resp_o   (axi_rsp_o.r.resp),
    .r_last_o   (axi_rsp_o.r.last),
    .req_valid_o(rd_req_valid),
    .req_itcm_o (rd_req_itcm),
    .req_o      (rd_req),
    .req_ready_i(rd_req_ready),
    .rsp_valid_i(rd_rsp_valid),
    .rsp_i      (rd_rsp)
  );

  // ---------------------------------------------------------------- TCM ports
  ib_axi_tcm_port #(
    .wide_req_t(wide_req_t)
  ) u_itcm_port (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .rd_valid_i     (rd_req_valid && rd_req_itcm),
    .rd_req_i       (rd_req),
    .rd_ready_o     (itcm_rd_ready),
    .rd_rsp_valid_o (itcm_rd_rsp_valid),
    .wr_valid_i     (wr_req_valid && wr_req_itcm),
    .wr_req_i       (wr_req),
    .wr_ready_o     (itcm_wr_ready),
    .wr_rsp_valid_o (itcm_wr_rsp_valid),
    .tcm_valid_o    (itcm_req_valid_o),
    .tcm_req_o      (itcm_req_o),
    .tcm_ready_i    (itcm_req_ready_i),
    .tcm_rsp_valid_i(itcm_rsp_valid_i)
  );

  ib_axi_tcm_port #(
    .wide_req_t(wide_req_t)
  ) u_dtcm_port (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .rd_valid_i     (rd_req_valid && !rd_req_itcm),
    .rd_req_i       (rd_req),
    .rd_ready_o     (dtcm_rd_ready),
    .rd_rsp_valid_o (dtcm_rd_rsp_valid),
    .wr_valid_i     (wr_req_valid && !wr_req_itcm),
    .wr_req_i       (wr_req),
    .wr_ready_o     (dtcm_wr_ready),
    .wr_rsp_valid_o (dtcm_wr_rsp_valid),
    .tcm_valid_o    (dtcm_req_valid_o),
    .tcm_req_o      (dtcm_req_o),
    .tcm_ready_i    (dtcm_req_ready_i),
    .tcm_rsp_valid_i(dtcm_rsp_valid_i)
  );

  assign wr_req_ready = wr_req_itcm ? itcm_wr_ready : dtcm_wr_ready;
  assign rd_req_ready = rd_req_itcm ? itcm_rd_ready : dtcm_rd_ready;

  // Each path has responses of one TCM outstanding at a time, so at most one is valid.
  assign wr_rsp_valid = itcm_wr_rsp_valid || dtcm_wr_rsp_valid;
  assign wr_rsp_ecc_err = itcm_wr_rsp_valid ? itcm_rsp_i.ecc_err : dtcm_rsp_i.ecc_err;
  assign rd_rsp_valid = itcm_rd_rsp_valid || dtcm_rd_rsp_valid;
  assign rd_rsp = itcm_rd_rsp_valid ? itcm_rsp_i : dtcm_rsp_i;

`ifndef SYNTHESIS
  // ---------------------------------------------------------------- AXI4 handshake rules
  // A source holds VALID and keeps the payload stable until the handshake (AXI4, "Handshake
  // process"): checked for the master's AW, W and AR and for this slave's B and R.
  logic       aw_wait;
  logic       w_wait;
  logic       ar_wait;
  logic       b_wait;
  logic       r_wait;
  logic       itcm_wait;
  logic       dtcm_wait;
  logic [4:0] master_flags;   // valids and readys driven by the master
  logic [4:0] slave_flags;    // valids and readys driven by this slave
  logic       b_known;
  logic       r_known;

  assign aw_wait = axi_req_i.aw_valid && !axi_rsp_o.aw_ready;
  assign w_wait = axi_req_i.w_valid && !axi_rsp_o.w_ready;
  assign ar_wait = axi_req_i.ar_valid && !axi_rsp_o.ar_ready;
  assign b_wait = axi_rsp_o.b_valid && !axi_req_i.b_ready;
  assign r_wait = axi_rsp_o.r_valid && !axi_req_i.r_ready;
  assign itcm_wait = itcm_req_valid_o && !itcm_req_ready_i;
  assign dtcm_wait = dtcm_req_valid_o && !dtcm_req_ready_i;
  assign master_flags = {axi_req_i.aw_valid, axi_req_i.w_valid, axi_req_i.ar_valid,
                         axi_req_i.b_ready, axi_req_i.r_ready};
  assign slave_flags = {axi_rsp_o.aw_ready, axi_rsp_o.w_ready, axi_rsp_o.ar_ready,
                        axi_rsp_o.b_valid, axi_rsp_o.r_valid};
  assign b_known = !$isunknown(axi_rsp_o.b);
  assign r_known = !$isunknown(axi_rsp_o.r);

  a_aw_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_wait |=> axi_req_i.aw_valid);
  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_wait |=> $stable(axi_req_i.aw));
  a_w_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_wait |=> axi_req_i.w_valid);
  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_wait |=> $stable(axi_req_i.w));
  a_ar_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_wait |=> axi_req_i.ar_valid);
  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_wait |=> $stable(axi_req_i.ar));
  a_b_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_wait |=> axi_rsp_o.b_valid);
  a_b_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_wait |=> $stable(axi_rsp_o.b));
  a_r_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_wait |=> axi_rsp_o.r_valid);
  a_r_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_wait |=> $stable(axi_rsp_o.r));
  // No X on a valid or ready, nor on the payload of a valid response.
  a_master_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(master_flags));
  a_slave_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(slave_flags));
  a_b_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_rsp_o.b_valid |-> b_known);
  a_r_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_rsp_o.r_valid |-> r_known);
  // TCM side: requests held stable until taken; one response per path at a time.
  a_itcm_req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) itcm_wait |=> itcm_req_valid_o);
  a_itcm_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) itcm_wait |=> $stable(itcm_req_o));
  a_dtcm_req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dtcm_wait |=> dtcm_req_valid_o);
  a_dtcm_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dtcm_wait |=> $stable(dtcm_req_o));
  a_one_wr_rsp :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(itcm_wr_rsp_valid && dtcm_wr_rsp_valid));
  a_one_rd_rsp :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(itcm_rd_rsp_valid && dtcm_rd_rsp_valid));
`endif

endmodule
