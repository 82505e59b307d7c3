// ib_instr_gen_flow: the control transfers of the random instruction-stream generator
// (ib_instr_gen): conditional branches and jumps forward to an item boundary (resolved when
// the program is laid out), auipc + jalr pairs, and calls of a short inline body that return
// through x1.
class ib_instr_gen_flow extends ib_instr_gen_ops;
  function new(ib_instr_gen_cfg knobs, bit [31:0] start);
    super.new(knobs, start);
  endfunction

  protected function int forward_target();
    return cur_item + 1 + int'($urandom % cfg.branch_max_skip);
  endfunction

  protected function void gen_branch();
    automatic string mn[6] = '{"beq", "bne", "blt", "bge", "bltu", "bgeu"};
    automatic logic [2:0] f3s[6] = '{3'b000, 3'b001, 3'b100, 3'b101, 3'b110, 3'b111};
    int unsigned k = $urandom % 6;
    if (chance(cfg.rvc_pct)) begin
      if ($urandom % 2 == 0) begin
        emit16(ib_instr_gen_enc::c_beqz(pick_src(1'b1), 9'd0), "c.beqz", 5'd0, FixCb,
               forward_target());
      end else begin
        emit16(ib_instr_gen_enc::c_bnez(pick_src(1'b1), 9'd0), "c.bnez", 5'd0, FixCb,
               forward_target());
      end
      return;
    end
    emit32(ib_instr_gen_enc::b_type(
           13'd0, pick_src(1'b0), pick_src(1'b0), f3s[k], ib_riscv_pkg::OPC_BRANCH), mn[k], 5'd0,
           FixB, forward_target());
  endfunction

  // A link register for a jump: none, x1 or another writable register.
  protected function reg_t pick_link();
    pick = $urandom % 3;
    case (pick)
      0: return 5'd0;
      1: return RegRa;
      default: return pick_dest(1'b0);
    endcase
  endfunction

  protected function void gen_jump();
    reg_t rd;
    reg_t rt;
    int   first;
    bit   rvc = chance(cfg.rvc_pct);
    pick = $urandom % 4;
    case (pick)
      0: begin  // jal / c.j / c.jal to a forward item
        if (rvc) begin
          if ($urandom % 2 == 0)
            emit16(ib_instr_gen_enc::c_j(12'd0), "c.j", 5'd0, FixCj, forward_target());
          else emit16(ib_instr_gen_enc::c_jal(12'd0), "c.jal", RegRa, FixCj, forward_target());
        end else begin
          rd = pick_link();
          emit32(ib_instr_gen_enc::j_type(21'd0, rd, ib_riscv_pkg::OPC_JAL), "jal", rd, FixJ,
                 forward_target());
        end
      end
      1: begin  // auipc + jalr (or auipc + addi + c.jr / c.jalr) to a forward item
        rt = pick_dest(1'b0);
        first = instrs.size();
        emit32(ib_instr_gen_enc::u_type(20'd0, rt, ib_riscv_pkg::OPC_AUIPC), "auipc", rt,
               FixPcrelHi, forward_target());
        if (rvc) begin
          emit_op_imm(12'd0, ib_riscv_pkg::F3_ADD, "addi", rt, rt);
          instrs[$].fix = FixPcrelLo;
          instrs[$].target_item = instrs[first].target_item;
          instrs[$].base = first;
          if ($urandom % 2 == 0) emit16(ib_instr_gen_enc::c_jr(rt), "c.jr", 5'd0);
          else emit16(ib_instr_gen_enc::c_jalr(rt), "c.jalr", RegRa);
        end else begin
          rd = pick_link();
          emit32(ib_instr_gen_enc::i_type(12'd0, rt, 3'b000, rd, ib_riscv_pkg::OPC_JALR), "jalr",
                 rd, FixPcrelLo, instrs[first].target_item, -1, first);
        end
      end
      default: begin  // call a short inline function and return
        gen_call(rvc);
      end
    endcase
  endfunction

  // call: jal x1 -> body; jal x0 -> after; body: 1..4 ALU instructions (x1 untouched);
  // return: jalr x0, 0(x1) (or c.jr x1), which lands on the jal x0 over the body.
  protected function void gen_call(bit rvc);
    int call_idx = instrs.size();
    int ret_idx;
    if (rvc) begin
      emit16(ib_instr_gen_enc::c_jal(12'd0), "c.jal", RegRa, FixCj, -1, call_idx + 2);
      emit16(ib_instr_gen_enc::c_j(12'd0), "c.j", 5'd0, FixCj, -1, -1);
    end else begin
      emit32(ib_instr_gen_enc::j_type(21'd0, RegRa, ib_riscv_pkg::OPC_JAL), "jal", RegRa, FixJ, -1,
             call_idx + 2);
      emit32(ib_instr_gen_enc::j_type(21'd0, 5'd0, ib_riscv_pkg::OPC_JAL), "jal", 5'd0, FixJ, -1,
             -1);
    end
    forbid_rd = RegRa;
    repeat (1 + $urandom % 4) gen_alu();
    forbid_rd = 5'd0;
    ret_idx = instrs.size();
    if (rvc) emit16(ib_instr_gen_enc::c_jr(RegRa), "c.jr", 5'd0);
    else
      emit32(ib_instr_gen_enc::i_type(12'd0, RegRa, 3'b000, 5'd0, ib_riscv_pkg::OPC_JALR), "jalr",
             5'd0);
    // The jump over the body goes to the instruction after the return.
    instrs[call_idx+1].target_instr = ret_idx + 1;
  endfunction
endclass
