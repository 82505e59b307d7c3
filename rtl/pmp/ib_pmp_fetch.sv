// ib_pmp_fetch: PMP check of instruction fetches, beside the frontend's two fetch ports.
//
// The frontend sends one 8-byte fetch block a cycle, to the ITCM port or the I-cache port,
// with the same address on both. Both 32-bit words of the block are checked for execute
// permission at the fetch privilege (the current privilege: every privilege change
// redirects fetch) in the request cycle, from the registered fetch address, and the result
// is registered. A denied word is reported like an uncorrectable error of that word: its bit
// of the response's ecc_err (ITCM) or bus_err (I-cache) is set, so the frontend marks the
// halfwords of the word as
// faulting and an instruction that uses one of them takes an instruction access fault
// only if it reaches writeback (a wrong-path fetch never traps).
// ITCM: the response comes exactly one cycle after the grant, so the check of the previous
// cycle is joined to it. I-cache: responses come in request order at any latency; the
// checks of the accepted requests wait in a FIFO, popped by each response and flushed by
// icache_kill (which drops every accepted request, including one accepted in that cycle).
// Latency: none added; the response path gains one OR per word.
module ib_pmp_fetch #(
  parameter ib_pkg::ib_cfg_t Cfg = ib_pkg::IbCfgFtl,
  parameter type fetch_req_t = ib_if_pkg::ib_fetch_req_t,
  parameter type fetch_rsp_t = ib_if_pkg::ib_fetch_rsp_t,
  parameter type ic_req_t = ib_if_pkg::ib_ic_req_t,
  parameter type ic_rsp_t = ib_if_pkg::ib_ic_rsp_t,
  parameter type region_t = ib_if_pkg::ib_pmp_region_t,
  parameter int unsigned Outstanding = 3   // I-cache requests the frontend keeps outstanding
) (
  // Clock and reset
  input  logic                                clk_i,
  input  logic                                rst_ni,
  // PMP state (CSR file, registered)
  input  region_t [ib_pkg::PmpMaxRegions-1:0] regions_i,
  input  logic                                machine_i,     // fetch privilege is M
  // ITCM fetch port, observed
  input  logic                                itcm_req_valid_i,
  input  fetch_req_t                          itcm_req_i,
  input  logic                                itcm_req_ready_i,
  input  fetch_rsp_t                          itcm_rsp_i,
  output fetch_rsp_t                          itcm_rsp_o,
  // I-cache fetch port, observed
  input  logic                                icache_req_valid_i,
  input  ic_req_t                             icache_req_i,
  input  logic                                icache_req_ready_i,
  input  logic                                icache_kill_i,
  input  logic                                icache_rsp_valid_i,
  input  ic_rsp_t                             icache_rsp_i,
  output ic_rsp_t                             icache_rsp_o
);
  localparam int unsigned Words = 2;

  // ---------------------------------------------------------------------------------------------
  // Check of the two words of the block at the fetch address
  // ---------------------------------------------------------------------------------------------
  logic [Words-1:0] deny;

  for (genvar w = 0; w < Words; w++) begin : g_word
    ib_pmp_check #(
      .Cfg     (Cfg),
      .region_t(region_t)
    ) u_check (
      .regions_i(regions_i),
      .word_i   ({itcm_req_i.addr[31:3], 1'(w)}),
      .machine_i(machine_i),
      .need_r_i (1'b0),
      .need_w_i (1'b0),
      .need_x_i (1'b1),
      .block_i  (1'b0),
      .deny_o   (deny[w])
    );
  end

  // ---------------------------------------------------------------------------------------------
  // ITCM: the response follows the grant by one cycle
  // ---------------------------------------------------------------------------------------------
  logic [Words-1:0] itcm_deny_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      itcm_deny_q <= '0;
    end else begin
      itcm_deny_q <= (itcm_req_valid_i && itcm_req_ready_i) ? deny : '0;
    end
  end

  always_comb begin
    itcm_rsp_o = itcm_rsp_i;
    itcm_rsp_o.ecc_err = itcm_rsp_i.ecc_err | itcm_deny_q;
  end

  // ---------------------------------------------------------------------------------------------
  // I-cache: checks of the outstanding requests, in order
  // ---------------------------------------------------------------------------------------------
  logic             ic_push;
  logic             ic_push_ready;
  logic             ic_head_valid;
  logic [Words-1:0] ic_head_deny;

  assign ic_push = icache_req_valid_i && icache_req_ready_i;

  ib_fifo #(
    .data_t     (logic [Words-1:0]),
    .Depth      (Outstanding),
    .FallThrough(1'b0)
  ) u_icache_checks (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (icache_kill_i),
    .in_valid_i (ic_push),
    .in_ready_o (ic_push_ready),
    .in_data_i  (deny),
    .out_valid_o(ic_head_valid),
    .out_ready_i(icache_rsp_valid_i),
    .out_data_o (ic_head_deny),
    .count_o    ()
  );

  always_comb begin
    icache_rsp_o = icache_rsp_i;
    icache_rsp_o.bus_err = icache_rsp_i.bus_err | (ic_head_valid ? ic_head_deny : '0);
  end

  // Both ports carry the same fetch-block address; block offsets are zero.
  logic unused_req;
  assign unused_req = ^{itcm_req_i.addr[2:0], icache_req_i};

`ifndef SYNTHESIS
  a_same_addr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    icache_req_valid_i |-> icache_req_i.addr == itcm_req_i.addr)
  else $error("ib_pmp_fetch: fetch ports carry different addresses");
  a_icache_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ic_push |-> ic_push_ready)
  else $error("ib_pmp_fetch: more I-cache requests outstanding than checks held");
  a_icache_rsp_has_check :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    icache_rsp_valid_i && !icache_kill_i |-> ic_head_valid)
  else $error("ib_pmp_fetch: I-cache response without an outstanding request");
`endif

endmodule
