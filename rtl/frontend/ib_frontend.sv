// ib_frontend: instruction fetch, branch prediction, realignment, compressed expansion and the
// instruction queue; delivers up to two instructions a cycle to decode.
//
// F1 (ib_fetch_pc, ib_bpu): fetch PC, prediction of the whole 8-byte fetch block (BTB, gshare,
// return stack), next PC (a predicted-taken block is followed directly by its target, with no
// bubble), request to the ITCM or I-cache port. F2: the response is appended to the
// realignment buffer (ib_realign). Third cycle: the two oldest instructions are assembled,
// expanded (ib_rvc_expand) and offered to decode through the instruction queue (ib_iq), which
// an empty queue bypasses; decode takes them in that cycle. A redirect in cycle T (backend)
// flushes F1, F2, the buffer and the queue and fetches the new PC in T+1; its first
// instruction is offered to decode in T+3; the redirect's checkpoint restores the global
// history and the return stack in T. Handshakes: fetch ports valid/ready with responses
// in order (ITCM exactly one cycle after the grant); decode fe_valid_o/de_ready_i per slot.
module ib_frontend #(
  parameter ib_pkg::ib_cfg_t Cfg = ib_pkg::IbCfgFtl,
  parameter type fetch_req_t = ib_if_pkg::ib_fetch_req_t,
  parameter type fetch_rsp_t = ib_if_pkg::ib_fetch_rsp_t,
  parameter type ic_req_t = ib_if_pkg::ib_ic_req_t,
  parameter type ic_rsp_t = ib_if_pkg::ib_ic_rsp_t
) (
  // Clock and reset
  input  logic                          clk_i,
  input  logic                          rst_ni,
  // Boot control
  input  logic                          fetch_enable_i,     // fetch nothing while low
  input  logic [31:0]                   boot_addr_i,        // first PC, halfword aligned
  input  logic                          fetch_user_i,       // fetches are in U-mode
  // ITCM fetch port (8-byte block, response exactly one cycle after the grant)
  output logic                          itcm_req_valid_o,
  output fetch_req_t                    itcm_req_o,
  input  logic                          itcm_req_ready_i,
  input  logic                          itcm_rsp_valid_i,
  input  fetch_rsp_t                    itcm_rsp_i,
  // I-cache fetch port (addresses outside ITCM, tagged responses in order, any latency)
  output logic                          icache_req_valid_o,
  output ic_req_t                       icache_req_o,
  input  logic                          icache_req_ready_i,
  input  logic                          icache_rsp_valid_i,
  input  ic_rsp_t                       icache_rsp_i,
  output logic                          icache_kill_o,      // drop every accepted request
  // Decode
  output logic [1:0]                    fe_valid_o,
  output ib_if_pkg::ib_fe_instr_t [1:0] fe_instr_o,
  input  logic [1:0]                    de_ready_i,         // [1] implies [0]
  // Redirect and predictor training from the backend
  input  logic                          redirect_valid_i,
  input  ib_if_pkg::ib_redirect_t       redirect_i,
  input  logic                          bp_update_valid_i,
  input  ib_if_pkg::ib_bp_update_t      bp_update_i
);
  import ib_pkg::*;
  import ib_if_pkg::*;
  import ib_frontend_pkg::*;

  localparam int unsigned IqCountBits = $clog2(Cfg.IqDepth + 1);

  if (Cfg.RealignHalfwords != 8) begin : g_bad_realign
    $fatal(1, "ib_frontend: RealignHalfwords must be 8, is %0d", Cfg.RealignHalfwords);
  end
  if (Cfg.IqDepth < 2 || Cfg.IqDepth > 7) begin : g_bad_iq
    $fatal(1, "ib_frontend: IqDepth must be 2..7, is %0d", Cfg.IqDepth);
  end

  // F1
  half_addr_t      fetch_pc;
  block_addr_t     fetch_next_blk;
  logic            fetch_fire;
  ib_fetch_block_t fetch_block;
  logic            fetch_advance;
  block_addr_t     fetch_blk_hold;
  half_addr_t      next_pc;
  // Flow control and response
  hw_count_t       fetch_hw;
  resv_count_t     resv_hw;
  hw_count_t       arrive_hw;
  logic            fetch_room;
  logic            rsp_valid;
  ib_fetch_block_t rsp_block;
  logic [63:0]     rsp_data;
  slot_mask_t      rsp_fault;
  logic            rsp_fits;
  // Refetch after a wrongly predicted length
  logic            refetch_req;
  logic            refetch_valid;
  half_addr_t      refetch_pc;
  ib_bp_ck_t       refetch_ck;
  // Assembled instructions
  ib_fe_instr_t [1:0] raw_instr;
  ib_fe_instr_t [1:0] push_instr;
  logic [1:0]         push_cnt;
  logic [IqCountBits-1:0] iq_count;

  // A backend redirect overrides a refetch of the same cycle.
  assign refetch_valid = refetch_req && !redirect_valid_i;

  ib_fetch_pc #(
    .Cfg        (Cfg),
    .fetch_req_t(fetch_req_t),
    .fetch_rsp_t(fetch_rsp_t),
    .ic_req_t   (ic_req_t),
    .ic_rsp_t   (ic_rsp_t)
  ) u_fetch_pc (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .fetch_enable_i    (fetch_enable_i),
    .boot_addr_i       (boot_addr_i),
    .fetch_user_i      (fetch_user_i),
    .itcm_req_valid_o  (itcm_req_valid_o),
    .itcm_req_o        (itcm_req_o),
    .itcm_req_ready_i  (itcm_req_ready_i),
    .itcm_rsp_valid_i  (itcm_rsp_valid_i),
    .itcm_rsp_i        (itcm_rsp_i),
    .icache_req_valid_o(icache_req_valid_o),
    .icache_req_o      (icache_req_o),
    .icache_req_ready_i(icache_req_ready_i),
    .icache_rsp_valid_i(icache_rsp_valid_i),
    .icache_rsp_i      (icache_rsp_i),
    .icache_kill_o     (icache_kill_o),
    .redirect_valid_i  (redirect_valid_i),
    .redirect_pc_i     (redirect_i.pc),
    .refetch_valid_i   (refetch_valid),
    .refetch_pc_i      (refetch_pc),
    .fetch_pc_o        (fetch_pc),
    .fetch_next_blk_o  (fetch_next_blk),
    .fetch_fire_o      (fetch_fire),
    .fetch_advance_o   (fetch_advance),
    .fetch_blk_hold_o  (fetch_blk_hold),
    .block_i           (fetch_block),
    .next_pc_i         (next_pc),
    .fetch_hw_o        (fetch_hw),
    .resv_hw_o         (resv_hw),
    .arrive_hw_o       (arrive_hw),
    .fetch_room_i      (fetch_room),
    .rsp_valid_o       (rsp_valid),
    .rsp_block_o       (rsp_block),
    .rsp_data_o        (rsp_data),
    .rsp_fault_o       (rsp_fault),
    .rsp_fits_i        (rsp_fits)
  );

  ib_bpu #(
    .Cfg(Cfg)
  ) u_bpu (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .fetch_pc_i       (fetch_pc),
    .fetch_next_blk_i (fetch_next_blk),
    .fetch_fire_i     (fetch_fire),
    .fetch_advance_i  (fetch_advance),
    .fetch_blk_hold_i (fetch_blk_hold),
    .block_o          (fetch_block),
    .next_pc_o        (next_pc),
    .redirect_valid_i (redirect_valid_i),
    .redirect_fence_i (redirect_i.bp_flush),
    .redirect_ck_i    (redirect_i.ck),
    .refetch_valid_i  (refetch_valid),
    .refetch_ck_i     (refetch_ck),
    .refetch_pc_i     (refetch_pc),
    .bp_update_valid_i(bp_update_valid_i),
    .bp_update_i      (bp_update_i)
  );

  ib_realign #(
    .Cfg(Cfg)
  ) u_realign (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .flush_i          (redirect_valid_i),
    .wr_valid_i       (rsp_valid),
    .wr_block_i       (rsp_block),
    .wr_data_i        (rsp_data),
    .wr_fault_i       (rsp_fault),
    .wr_fits_o        (rsp_fits),
    .fetch_hw_i       (fetch_hw),
    .resv_hw_i        (resv_hw),
    .arrive_hw_i      (arrive_hw),
    .fetch_room_o     (fetch_room),
    .instr_o          (raw_instr),
    .push_cnt_o       (push_cnt),
    .iq_count_i       (iq_count),
    .refetch_valid_o  (refetch_req),
    .refetch_pc_o     (refetch_pc),
    .refetch_ck_o     (refetch_ck)
  );

  // Compressed expansion of both assembled instructions.
  for (genvar g = 0; g < 2; g++) begin : g_expand
    logic [31:0] expanded;
    logic        illegal;

    ib_rvc_expand u_rvc_expand (
      .instr_i  (raw_instr[g].raw[15:0]),
      .instr_o  (expanded),
      .illegal_o(illegal)
    );

    always_comb begin
      push_instr[g] = raw_instr[g];
      if (raw_instr[g].rvc) begin
        push_instr[g].instr = expanded;
        push_instr[g].rvc_illegal = illegal;
      end
    end
  end

  ib_iq #(
    .Cfg(Cfg)
  ) u_iq (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (redirect_valid_i),
    .push_cnt_i  (push_cnt),
    .push_instr_i(push_instr),
    .count_o     (iq_count),
    .fe_valid_o  (fe_valid_o),
    .fe_instr_o  (fe_instr_o),
    .de_ready_i  (de_ready_i)
  );

  // The redirect's kind is for the backend's bookkeeping; the frontend flushes on every
  // redirect and flushes the BTB on bp_flush.
  logic unused_redirect_kind;
  assign unused_redirect_kind = ^redirect_i.kind;

`ifndef SYNTHESIS
  // A redirect in cycle T empties the frontend: the new path's first block is requested in
  // T+1 and written into the realignment buffer at the end of T+2, so decode is offered
  // nothing in T+1 and T+2.
  a_redirect_empties :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   redirect_valid_i |=> !fe_valid_o[0] ##1 !fe_valid_o[0]);
  // The I-cache drops its outstanding answers on every redirect.
  a_redirect_kills_icache :
  assert property (@(posedge clk_i) disable iff (!rst_ni) redirect_valid_i |-> icache_kill_o);
  // Decode slots are offered and taken in order.
  a_valid_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fe_valid_o[1] |-> fe_valid_o[0]);
  // A fetch fault is an access fault (no misaligned fetch exists with compressed
  // instructions) and names a halfword of the instruction.
  for (genvar g = 0; g < 2; g++) begin : g_fault_check
    a_fault_access :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     fe_valid_o[g] |-> fe_instr_o[g].fault != FE_FAULT_ALIGN);
    a_fault_tval :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     fe_valid_o[g] && fe_instr_o[g].fault == FE_FAULT_ACCESS
                     |-> fe_instr_o[g].fault_tval == fe_instr_o[g].pc ||
                         (!fe_instr_o[g].rvc && fe_instr_o[g].fault_tval == fe_instr_o[g].pc + 2));
  end
`endif

endmodule
