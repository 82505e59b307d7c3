// ib_decode_stage: D stage. Two decoders on the two oldest instruction-queue entries and the
// two-entry decode register that feeds issue.
//
// Each decoded entry carries PC, raw bits, length, prediction metadata and the exceptions known
// at decode (fetch fault: cause 0 or 1 with the faulting address; reserved compressed or
// 32-bit encoding: cause 2 with the instruction bits), and its pairing class (serial, solo,
// memory, multiply/divide, control transfer, late result).
// Register order: slot 0 is older. After issue takes slot 0 alone, slot 1 moves to slot 0 and
// becomes the older instruction of the next pair; queue entries fill the free slots in order.
// Handshake: entry i of the queue moves when fe_valid_i[i] && de_ready_o[i]; de_ready_o[1]
// implies de_ready_o[0]. de_ready_o counts the slots free after this cycle's issue and does
// not depend on a flush: in a redirect cycle the frontend empties its queue and this register
// is cleared, so the handshake of that cycle has no effect on either side.
// Decode redirect: a jal, c.j or c.jal that the frontend did not predict taken (a BTB miss)
// redirects the frontend in its first cycle in the register (redirect_valid_o, target
// pc + imm, checkpoint after the jump); it is then shown to issue as predicted taken to that
// target, so execute confirms it. Instructions behind it, taken from the queue in the cycle it
// enters or in the redirect cycle, are wrong path and dropped (the redirect flushes the queue).
// Latency: one cycle (queue head to issue).
module ib_decode_stage #(
  parameter ib_pkg::ib_cfg_t Cfg = ib_pkg::IbCfgFtl
) (
  // Clock and reset
  input  logic                               clk_i,
  input  logic                               rst_ni,
  // Frontend instruction queue head
  input  logic [1:0]                         fe_valid_i,
  input  ib_if_pkg::ib_fe_instr_t [1:0]      fe_instr_i,
  output logic [1:0]                         de_ready_o,
  // Issue: slot 0 issues; slot 1 issues (implies slot 0)
  input  logic [1:0]                         issue_i,
  input  logic                               flush_i,     // redirect from execute or writeback
  // Cache-block operation rule of the current privilege (CSR unit, registered)
  input  logic                               cbo_cf_illegal_i,
  input  logic                               cbo_inval_illegal_i,
  input  logic                               cbo_inval_flush_i,
  // Decode register towards issue
  output logic [1:0]                         d_valid_o,
  output ib_backend_pkg::ib_dec_t [1:0]      d_entry_o,
  // Redirect of a direct jump that missed the BTB (backend redirects have priority)
  output logic                               redirect_valid_o,
  output logic [31:0]                        redirect_pc_o,
  output ib_if_pkg::ib_bp_ck_t               redirect_ck_o
);
  import ib_if_pkg::*;
  import ib_riscv_pkg::*;
  import ib_backend_pkg::*;

  if (ib_pkg::IssueWidth != 2) begin : g_bad_issue_width
    $fatal(
      1, "ib_decode_stage: written for two slots, ib_pkg::IssueWidth is %0d", ib_pkg::IssueWidth
    );
  end
  if (Cfg.IqDepth < 2) begin : g_bad_iq_depth
    $fatal(1, "ib_decode_stage: the queue must present two entries, IqDepth is %0d", Cfg.IqDepth);
  end

  // CSR reads that need no serialization (see the serial class below)
  function automatic logic csr_fast_read(ib_csr_op_e op, logic [4:0] rs1, logic [11:0] addr);
    return (op != CSR_OP_RW) && (rs1 == 5'd0) &&
           ((addr == CSR_MEPC) || (addr == CSR_MCAUSE) || (addr == CSR_MSCRATCH));
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Decoders and decode records
  // ---------------------------------------------------------------------------------------------
  ib_uop_t [1:0] uop;
  ib_dec_t [1:0] dec;
  logic [1:0]    jump_miss;    // a direct jump not predicted taken

  for (genvar s = 0; s < 2; s++) begin : g_dec
    ib_fe_instr_t fe;
    assign fe = fe_instr_i[s];

    ib_decoder u_decoder (
      .instr_i            (fe.instr),
      .cbo_cf_illegal_i   (cbo_cf_illegal_i),
      .cbo_inval_illegal_i(cbo_inval_illegal_i),
      .cbo_inval_flush_i  (cbo_inval_flush_i),
      .uop_o              (uop[s])
    );

    always_comb begin
      dec[s].pc = fe.pc;
      dec[s].raw = fe.raw;
      dec[s].rvc = fe.rvc;
      dec[s].uop = uop[s];
      dec[s].bp = fe.bp;
      dec[s].exc = 1'b0;
      dec[s].exc_cause = '0;
      dec[s].exc_tval = '0;
      // Exception priority within one instruction: fetch fault before illegal instruction.
      if (fe.fault != FE_FAULT_NONE) begin
        dec[s].exc = 1'b1;
        dec[s].exc_cause = (fe.fault == FE_FAULT_ALIGN) ? EXC_INSTR_MISALIGNED : EXC_INSTR_ACCESS;
        dec[s].exc_tval = fe.fault_tval;
      end else if (fe.rvc_illegal || uop[s].illegal) begin
        dec[s].exc = 1'b1;
        dec[s].exc_cause = EXC_ILLEGAL_INSTR;
        dec[s].exc_tval = fe.rvc ? {16'h0000, fe.raw[15:0]} : fe.raw;
      end
      // An instruction that traps claims no register and uses no unit.
      if (dec[s].exc) begin
        dec[s].uop.rd_we = 1'b0;
        dec[s].uop.rs1_re = 1'b0;
        dec[s].uop.rs2_re = 1'b0;
      end
      dec[s].is_mem = !dec[s].exc && (uop[s].fu == FU_LSU);
      dec[s].is_muldiv = !dec[s].exc && ((uop[s].fu == FU_MUL) || (uop[s].fu == FU_DIV));
      dec[s].is_cfi = !dec[s].exc && ((uop[s].fu == FU_BRANCH) || fe.bp.taken);
      // A read of mepc, mcause or mscratch (csrrs/csrrc with rs1 = x0 or a zero immediate) does
      // not serialize: every write of these CSRs comes from a serializing instruction, a trap
      // or a popping mret, each of which flushes or holds everything behind it, so a handler's
      // prologue reads them at the pace of ALU instructions.
      dec[s].serial = dec[s].exc || ((uop[s].fu == FU_CSR) && !csr_fast_read(
                          uop[s].csr_op, uop[s].rs1, uop[s].csr_addr)) ||
                      (uop[s].fu == FU_SYS) ||
                      ((uop[s].fu == FU_LSU) &&
                       ((uop[s].lsu_op == LSU_FENCE) || (uop[s].lsu_op == LSU_FENCE_I)));
      // A predicted-taken instruction that is no control transfer (a BTB alias) always
      // mispredicts: it issues alone. A CSR read that does not serialize issues alone too: the
      // CSR unit serves slot 0 only.
      dec[s].solo = !dec[s].exc && (((uop[s].fu != FU_BRANCH) && fe.bp.taken) ||
                                    (uop[s].fu == FU_CSR));
      // An iterative multiplier (MulImpl) has its result at the end of execute, like the divider.
      dec[s].late = !dec[s].exc && uop[s].rd_we &&
                    (((uop[s].fu == FU_MUL) && (Cfg.MulImpl == ib_pkg::MulImplPipelined)) ||
                     (uop[s].fu == FU_LSU));
    end

    assign jump_miss[s] = !dec[s].exc && (uop[s].fu == FU_BRANCH) && (uop[s].br_op == BR_JAL) &&
                          !fe.bp.taken;
  end

  // ---------------------------------------------------------------------------------------------
  // Decode register: entries kept after issue, free slots, refill from the queue
  // ---------------------------------------------------------------------------------------------
  logic [1:0]    d_valid_q;
  ib_dec_t [1:0] d_q;
  logic [1:0]    jump_q;       // entry is a direct jump redirected from decode
  logic [1:0]    pend_q;       // its redirect is sent in this cycle
  logic [1:0]    keep_valid;
  ib_dec_t [1:0] keep_entry;
  logic [1:0]    keep_jump;
  logic [1:0]    accept;
  logic [1:0]    d_valid_d;
  ib_dec_t [1:0] d_d;
  logic [1:0]    jump_d;
  logic [1:0]    pend_d;
  logic          dec_redirect;

  always_comb begin
    keep_valid = d_valid_q;
    keep_entry = d_q;
    keep_jump = jump_q;
    if (issue_i[1]) begin
      keep_valid = 2'b00;
    end else if (issue_i[0]) begin
      keep_valid = {1'b0, d_valid_q[1]};
      keep_entry[0] = d_q[1];
      keep_jump[0] = jump_q[1];
    end
  end

  // One slot is free unless two are kept; two are free when none is kept. Nothing is taken in
  // a decode-redirect cycle, nor behind a jump that will redirect: both are wrong path.
  assign dec_redirect = |(d_valid_q & pend_q);
  assign de_ready_o[0] = !keep_valid[1];
  assign de_ready_o[1] = !keep_valid[0];
  assign accept[0] = fe_valid_i[0] && de_ready_o[0] && !dec_redirect;
  assign accept[1] = fe_valid_i[1] && de_ready_o[1] && accept[0] && !jump_miss[0];

  // d_load: the entries that take new contents, before the flush; the data registers load on
  // it alone, so the mispredict and trap flush (late in the cycle) reach only the valid bits.
  logic [1:0] d_load;

  always_comb begin
    d_d = keep_entry;
    d_valid_d = keep_valid;
    jump_d = keep_jump;
    pend_d = 2'b00;
    if (keep_valid[0]) begin
      if (!keep_valid[1]) begin
        d_d[1] = dec[0];
        d_valid_d[1] = accept[0];
        jump_d[1] = jump_miss[0];
        pend_d[1] = accept[0] && jump_miss[0];
      end
    end else begin
      d_d[0] = dec[0];
      d_d[1] = dec[1];
      d_valid_d = accept;
      jump_d = jump_miss;
      pend_d = accept & jump_miss;
    end
    d_load = d_valid_d;
    if (flush_i) begin
      d_valid_d = 2'b00;
      pend_d = 2'b00;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_valid_q <= 2'b00;
      jump_q <= 2'b00;
      pend_q <= 2'b00;
    end else begin
      d_valid_q <= d_valid_d;
      jump_q <= jump_d & d_valid_d;
      pend_q <= pend_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (d_load[0]) begin
      d_q[0] <= d_d[0];
    end
    if (d_load[1]) begin
      d_q[1] <= d_d[1];
    end
  end

  // A redirected jump is shown to issue as predicted taken to its target (pc + imm), which
  // issue compares with its own sum: execute sees no mispredict.
  logic [1:0][31:0] jump_target;
  logic             redir_slot;
  logic [31:0]      redir_link;

  for (genvar s = 0; s < 2; s++) begin : g_jump_target
    assign jump_target[s] = d_q[s].pc + d_q[s].uop.imm;
  end

  always_comb begin
    d_entry_o = d_q;
    for (int s = 0; s < 2; s++) begin
      if (jump_q[s]) begin
        d_entry_o[s].bp.taken = 1'b1;
        d_entry_o[s].bp.target = jump_target[s];
      end
    end
  end

  assign d_valid_o = d_valid_q;

  // At most one entry redirects in a cycle (nothing is taken behind it).
  assign redir_slot = !(d_valid_q[0] && pend_q[0]);
  assign redir_link = d_q[redir_slot].pc + (d_q[redir_slot].rvc ? 32'd2 : 32'd4);
  assign redirect_valid_o = dec_redirect;
  assign redirect_pc_o = jump_target[redir_slot];
  assign redirect_ck_o = bp_ck_after(d_q[redir_slot].bp, d_q[redir_slot].uop.cfi, 1'b1,
                                     redir_link[31:1], Cfg.RasDepth);

  logic unused_link_bit;
  assign unused_link_bit = redir_link[0];

`ifndef SYNTHESIS
  // In-order queue handshake and register occupancy.
  a_ready_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) de_ready_o[1] |-> de_ready_o[0])
  else $error("ib_decode_stage: de_ready[1] without de_ready[0]");
  a_valid_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) d_valid_q[1] |-> d_valid_q[0])
  else $error("ib_decode_stage: slot 1 valid without slot 0");
  a_issue_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_i[1] |-> issue_i[0])
  else $error("ib_decode_stage: slot 1 issued without slot 0");
  a_issue_valid0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_i[0] |-> d_valid_q[0])
  else $error("ib_decode_stage: issue of an empty slot 0");
  a_issue_valid1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_i[1] |-> d_valid_q[1])
  else $error("ib_decode_stage: issue of an empty slot 1");
  a_flush_clears :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i |=> d_valid_q == 2'b00)
  else $error("ib_decode_stage: decode register not cleared by a flush");
  // A decode redirect names one entry, the youngest one, and is sent once.
  a_redirect_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(d_valid_q & pend_q))
  else $error("ib_decode_stage: two decode redirects in one cycle");
  a_redirect_youngest :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    d_valid_q[0] && pend_q[0] |-> !d_valid_q[1])
  else $error("ib_decode_stage: an instruction behind a redirecting jump");
  a_redirect_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) redirect_valid_o |=> !redirect_valid_o)
  else $error("ib_decode_stage: decode redirect sent twice");
`endif

endmodule
