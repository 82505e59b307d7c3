// ib_ex_pipe: the per-pipe datapath of the execute stage: operand forwarding, ALU, branch
// unit, next-PC and misprediction.
//
// Operands: one-hot five-way select (registered in issue) between the operand register and the
// memory and writeback results of both pipes; then the pc/imm selects of the ALU. ALU and
// branch unit work in parallel (each one 32-bit carry chain).
// Resolution: a conditional branch mispredicts when its direction differs from the
// prediction, or when taken and its target (pc + imm, compared in issue) differs from the
// predicted one; jal mispredicts from issue-time values alone; jalr compares the target from
// the branch unit's adder; a predicted-taken instruction that is no control transfer always
// mispredicts and redirects to its link address. ck_after_o is the predictor state after the
// instruction (ib_if_pkg::bp_ck_after): the checkpoint of its redirect and of a later trap.
// Combinational, no latency, no handshake. The caller qualifies the outputs with the slot's
// valid and resolution state.
module ib_ex_pipe #(
  parameter ib_pkg::ib_cfg_t Cfg = ib_pkg::IbCfgFtl
) (
  // Instruction
  input  ib_backend_pkg::ib_is_slot_t slot_i,
  // Operand registers and their registered source selects
  input  logic [31:0]                 op_a_i,
  input  logic [31:0]                 op_b_i,
  input  ib_backend_pkg::ib_fwd_sel_t sel_a_i,
  input  ib_backend_pkg::ib_fwd_sel_t sel_b_i,
  // Forwarding sources
  input  logic [1:0][31:0]            mem_fwd_i,
  input  logic [1:0][31:0]            wb_fwd_i,
  // Forwarded register values
  output logic [31:0]                 rs1_o,
  output logic [31:0]                 rs2_o,
  // Result of ALU or link, next PC
  output logic [31:0]                 result_o,
  output logic [31:0]                 npc_o,
  // Control transfer
  output logic                        mispredict_o,
  output logic [31:0]                 redirect_pc_o,
  output ib_if_pkg::ib_bp_update_t    bp_update_o,
  output ib_if_pkg::ib_bp_ck_t        ck_after_o
);
  import ib_if_pkg::*;
  import ib_backend_pkg::*;

  // The instruction's micro-operation: the pipe reads its ALU, branch and operand fields; the
  // others (memory, multiply, divide, CSR, system) are for the shared units of execute.
  /* verilator lint_off UNUSEDSIGNAL */
  ib_uop_t uop;
  /* verilator lint_on UNUSEDSIGNAL */
  assign uop = slot_i.dec.uop;

  // ---------------------------------------------------------------------------------------------
  // Operands
  // ---------------------------------------------------------------------------------------------
  logic [31:0] alu_a;
  logic [31:0] alu_b;

  assign rs1_o = fwd_mux(sel_a_i, op_a_i, mem_fwd_i, wb_fwd_i);
  assign rs2_o = fwd_mux(sel_b_i, op_b_i, mem_fwd_i, wb_fwd_i);
  assign alu_a = uop.op_a_pc ? slot_i.dec.pc : rs1_o;
  assign alu_b = uop.op_b_imm ? uop.imm : rs2_o;

  // ---------------------------------------------------------------------------------------------
  // ALU and branch unit
  // ---------------------------------------------------------------------------------------------
  logic [31:0] alu_result;
  logic        bu_taken;
  logic [31:0] bu_target;

  ib_alu u_alu (
    .op_i    (uop.alu_op),
    .a_i     (alu_a),
    .b_i     (alu_b),
    .result_o(alu_result)
  );

  ib_branch_unit u_branch_unit (
    .op_i    (uop.br_op),
    .pc_i    (slot_i.dec.pc),
    .rs1_i   (rs1_o),
    .rs2_i   (rs2_o),
    .imm_i   (uop.imm),
    .rvc_i   (slot_i.dec.rvc),
    .taken_o (bu_taken),
    .target_o(bu_target),
    .link_o  ()
  );

  // ---------------------------------------------------------------------------------------------
  // Resolution
  // ---------------------------------------------------------------------------------------------
  logic        is_branch;
  logic        is_jal;
  logic        is_jalr;
  logic        taken;
  logic [31:0] target;

  assign is_branch = (uop.fu == FU_BRANCH);
  assign is_jal = is_branch && (uop.br_op == BR_JAL);
  assign is_jalr = is_branch && (uop.br_op == BR_JALR);
  assign taken = is_branch && (is_jal || is_jalr || bu_taken);
  // jal and conditional targets come from the issue-stage adder; jalr from the branch unit.
  assign target = is_jalr ? bu_target : slot_i.br_target;

  always_comb begin
    if (is_jalr) begin
      mispredict_o = !slot_i.dec.bp.taken || (bu_target != slot_i.dec.bp.target);
    end else if (is_jal) begin
      mispredict_o = !slot_i.dec.bp.taken || slot_i.target_miss;
    end else if (is_branch) begin
      mispredict_o = (bu_taken != slot_i.dec.bp.taken) || (bu_taken && slot_i.target_miss);
    end else begin
      mispredict_o = slot_i.dec.bp.taken;
    end
  end

  assign npc_o = taken ? target : slot_i.link;
  assign redirect_pc_o = npc_o;
  assign result_o = is_branch ? slot_i.link : alu_result;

  assign ck_after_o = bp_ck_after(slot_i.dec.bp, is_branch ? uop.cfi : CFI_NONE, taken,
                                 slot_i.link[31:1], Cfg.RasDepth);

  always_comb begin
    bp_update_o.pc = slot_i.dec.pc;
    bp_update_o.rvc = slot_i.dec.rvc;
    bp_update_o.kind = is_branch ? uop.cfi : CFI_NONE;
    bp_update_o.taken = taken;
    bp_update_o.target = target;
    bp_update_o.mispredict = mispredict_o;
    bp_update_o.bp = slot_i.dec.bp;
  end

endmodule
