// ib_instr_gen_ops: the instruction classes of the random instruction-stream generator
// (ib_instr_gen): ALU, bitmanip, Zicond, multiply, divide, loads and stores in the DTCM
// scratch region (through x8 or a base register set in the item, with address hazards between
// a store and a load of the same bytes), CSR accesses, code written at run time, atomics, ITCM
// loads, peripheral-port accesses (a load of a word just written among them), accesses to
// Memory and Uncached memory over the AXI data master (behind a knob), traps and fences.
class ib_instr_gen_ops extends ib_instr_gen_base;
  function new(ib_instr_gen_cfg knobs, bit [31:0] start);
    super.new(knobs, start);
  endfunction
  // ---------------------------------------------------------------------------------------------
  // Instruction classes
  // ---------------------------------------------------------------------------------------------
  protected function void gen_alu();
    reg_t rd;
    reg_t rs1;
    reg_t rs2;
    if (chance(cfg.rvc_pct)) begin
      pick = $urandom % 10;
      case (pick)
        0: begin
          rd = pick_dest(1'b0);
          emit16(ib_instr_gen_enc::c_addi(rd, nonzero_imm6()), "c.addi", rd);
        end
        1: begin
          rd = pick_dest(1'b0);
          emit16(ib_instr_gen_enc::c_li(rd, 6'($urandom)), "c.li", rd);
        end
        2: begin
          do rd = pick_dest(1'b0); while (rd == 2);
          emit16(ib_instr_gen_enc::c_lui(rd, nonzero_imm6()), "c.lui", rd);
        end
        3: begin
          rd = pick_dest(1'b0);
          emit16(ib_instr_gen_enc::c_mv(rd, pick_src_nonzero(1'b0)), "c.mv", rd);
        end
        4: begin
          rd = pick_dest(1'b0);
          emit16(ib_instr_gen_enc::c_add(rd, pick_src_nonzero(1'b0)), "c.add", rd);
        end
        5: begin
          automatic logic [1:0] f2 = 2'($urandom);
          automatic string mn[4] = '{"c.sub", "c.xor", "c.or", "c.and"};
          rd = pick_dest(1'b1);
          emit16(ib_instr_gen_enc::c_arith(f2, rd, pick_src(1'b1)), mn[f2], rd);
        end
        6: begin
          rd = pick_dest(1'b1);
          emit16(ib_instr_gen_enc::c_srli(rd, 5'(1 + $urandom % 31)), "c.srli", rd);
        end
        7: begin
          rd = pick_dest(1'b1);
          emit16(ib_instr_gen_enc::c_srai(rd, 5'(1 + $urandom % 31)), "c.srai", rd);
        end
        8: begin
          rd = pick_dest(1'b1);
          emit16(ib_instr_gen_enc::c_andi(rd, 6'($urandom)), "c.andi", rd);
        end
        default: begin
          rd = pick_dest(1'b0);
          emit16(ib_instr_gen_enc::c_slli(rd, 5'(1 + $urandom % 31)), "c.slli", rd);
        end
      endcase
      return;
    end
    rd = pick_dest(1'b0);
    rs1 = pick_src(1'b0);
    rs2 = pick_src(1'b0);
    pick = $urandom % 21;
    case (pick)
      0: emit_op(7'b000_0000, 3'b000, "add", rd, rs1, rs2);
      1: emit_op(7'b010_0000, 3'b000, "sub", rd, rs1, rs2);
      2: emit_op(7'b000_0000, 3'b001, "sll", rd, rs1, rs2);
      3: emit_op(7'b000_0000, 3'b010, "slt", rd, rs1, rs2);
      4: emit_op(7'b000_0000, 3'b011, "sltu", rd, rs1, rs2);
      5: emit_op(7'b000_0000, 3'b100, "xor", rd, rs1, rs2);
      6: emit_op(7'b000_0000, 3'b101, "srl", rd, rs1, rs2);
      7: emit_op(7'b010_0000, 3'b101, "sra", rd, rs1, rs2);
      8: emit_op(7'b000_0000, 3'b110, "or", rd, rs1, rs2);
      9: emit_op(7'b000_0000, 3'b111, "and", rd, rs1, rs2);
      10: emit_op_imm(12'($urandom), 3'b000, "addi", rd, rs1);
      11: emit_op_imm(12'($urandom), 3'b010, "slti", rd, rs1);
      12: emit_op_imm(12'($urandom), 3'b011, "sltiu", rd, rs1);
      13: emit_op_imm(12'($urandom), 3'b100, "xori", rd, rs1);
      14: emit_op_imm(12'($urandom), 3'b110, "ori", rd, rs1);
      15: emit_op_imm(12'($urandom), 3'b111, "andi", rd, rs1);
      16: emit_op_imm({7'b000_0000, 5'($urandom)}, 3'b001, "slli", rd, rs1);
      17: emit_op_imm({7'b000_0000, 5'($urandom)}, 3'b101, "srli", rd, rs1);
      18: emit_op_imm({7'b010_0000, 5'($urandom)}, 3'b101, "srai", rd, rs1);
      19: emit32(ib_instr_gen_enc::u_type(20'($urandom), rd, ib_riscv_pkg::OPC_LUI), "lui", rd);
      default: begin
        emit32(ib_instr_gen_enc::u_type(20'($urandom), rd, ib_riscv_pkg::OPC_AUIPC), "auipc", rd);
      end
    endcase
  endfunction

  // Zba, Zbb, Zbs and Zbkb.
  protected function void gen_bitmanip();
    reg_t rd = pick_dest(1'b0);
    reg_t rs1 = pick_src(1'b0);
    reg_t rs2 = pick_src(1'b0);
    logic [4:0] shamt = 5'($urandom);
    pick = $urandom % 33;
    case (pick)
      0: emit_op(7'b001_0000, 3'b010, "sh1add", rd, rs1, rs2);
      1: emit_op(7'b001_0000, 3'b100, "sh2add", rd, rs1, rs2);
      2: emit_op(7'b001_0000, 3'b110, "sh3add", rd, rs1, rs2);
      3: emit_op(7'b010_0000, 3'b111, "andn", rd, rs1, rs2);
      4: emit_op(7'b010_0000, 3'b110, "orn", rd, rs1, rs2);
      5: emit_op(7'b010_0000, 3'b100, "xnor", rd, rs1, rs2);
      6: emit_op_imm(12'h600, 3'b001, "clz", rd, rs1);
      7: emit_op_imm(12'h601, 3'b001, "ctz", rd, rs1);
      8: emit_op_imm(12'h602, 3'b001, "cpop", rd, rs1);
      9: emit_op(7'b000_0101, 3'b110, "max", rd, rs1, rs2);
      10: emit_op(7'b000_0101, 3'b111, "maxu", rd, rs1, rs2);
      11: emit_op(7'b000_0101, 3'b100, "min", rd, rs1, rs2);
      12: emit_op(7'b000_0101, 3'b101, "minu", rd, rs1, rs2);
      13: emit_op_imm(12'h604, 3'b001, "sext.b", rd, rs1);
      14: emit_op_imm(12'h605, 3'b001, "sext.h", rd, rs1);
      15: emit_op(7'b000_0100, 3'b100, "zext.h", rd, rs1, 5'd0);
      16: emit_op(7'b011_0000, 3'b001, "rol", rd, rs1, rs2);
      17: emit_op(7'b011_0000, 3'b101, "ror", rd, rs1, rs2);
      18: emit_op_imm({7'b011_0000, shamt}, 3'b101, "rori", rd, rs1);
      19: emit_op_imm(12'h287, 3'b101, "orc.b", rd, rs1);
      20: emit_op_imm(12'h698, 3'b101, "rev8", rd, rs1);
      21: emit_op(7'b010_0100, 3'b001, "bclr", rd, rs1, rs2);
      22: emit_op_imm({7'b010_0100, shamt}, 3'b001, "bclri", rd, rs1);
      23: emit_op(7'b010_0100, 3'b101, "bext", rd, rs1, rs2);
      24: emit_op_imm({7'b010_0100, shamt}, 3'b101, "bexti", rd, rs1);
      25: emit_op(7'b011_0100, 3'b001, "binv", rd, rs1, rs2);
      26: emit_op_imm({7'b011_0100, shamt}, 3'b001, "binvi", rd, rs1);
      27: emit_op(7'b001_0100, 3'b001, "bset", rd, rs1, rs2);
      28: emit_op_imm({7'b001_0100, shamt}, 3'b001, "bseti", rd, rs1);
      29: emit_op(7'b000_0100, 3'b100, "pack", rd, rs1, pick_src_nonzero(1'b0));
      30: emit_op(7'b000_0100, 3'b111, "packh", rd, rs1, rs2);
      31: emit_op_imm(12'h687, 3'b101, "brev8", rd, rs1);
      default: begin
        if ($urandom % 2 == 0) emit_op_imm(12'h08F, 3'b001, "zip", rd, rs1);
        else emit_op_imm(12'h08F, 3'b101, "unzip", rd, rs1);
      end
    endcase
  endfunction

  protected function void gen_zicond();
    reg_t rd = pick_dest(1'b0);
    if ($urandom % 2 == 0)
      emit_op(7'b000_0111, 3'b101, "czero.eqz", rd, pick_src(1'b0), pick_src(1'b0));
    else emit_op(7'b000_0111, 3'b111, "czero.nez", rd, pick_src(1'b0), pick_src(1'b0));
  endfunction

  protected function void gen_mul();
    automatic string mn[4] = '{"mul", "mulh", "mulhsu", "mulhu"};
    logic [2:0] f3 = 3'($urandom % 4);
    reg_t rd = pick_dest(1'b0);
    emit_op(ib_riscv_pkg::F7_MULDIV, f3, mn[f3[1:0]], rd, pick_src(1'b0), pick_src(1'b0));
  endfunction

  // Random operands, or with div_special_pct a zero divisor (x0) or INT_MIN / -1.
  protected function void gen_div();
    automatic string mn[4] = '{"div", "divu", "rem", "remu"};
    logic [2:0] f3 = 3'(4 + $urandom % 4);
    reg_t rd = pick_dest(1'b0);
    reg_t ra;
    reg_t rb;
    if (chance(cfg.div_special_pct)) begin
      if ($urandom % 2 == 0) begin
        emit_op(ib_riscv_pkg::F7_MULDIV, f3, mn[f3[1:0]], rd, pick_src(1'b0), 5'd0);
      end else begin
        ra = pick_dest(1'b0);
        do rb = pick_dest(1'b0); while (rb == ra);
        emit32(ib_instr_gen_enc::u_type(20'h80000, ra, ib_riscv_pkg::OPC_LUI), "lui", ra);
        emit_op_imm(12'hFFF, ib_riscv_pkg::F3_ADD, "addi", rb, 5'd0);
        emit_op(ib_riscv_pkg::F7_MULDIV, f3, mn[f3[1:0]], rd, ra, rb);
      end
    end else begin
      emit_op(ib_riscv_pkg::F7_MULDIV, f3, mn[f3[1:0]], rd, pick_src(1'b0), pick_src(1'b0));
    end
  endfunction

  // Offset of an access of size bytes in the scratch region, following the stride pattern.
  protected function int unsigned mem_offset(int unsigned size);
    int unsigned off;
    if (cfg.mem_stride != 0) begin
      off = mem_cursor;
      mem_cursor = (mem_cursor + cfg.mem_stride) % cfg.mem_region_bytes;
    end else begin
      off = $urandom % cfg.mem_region_bytes;
    end
    off = off & ~(size - 1);
    if (off + size > cfg.mem_region_bytes) off = cfg.mem_region_bytes - size;
    return off;
  endfunction

  // Misaligned on purpose: an aligned offset plus 1..size-1 (stays inside the region).
  protected function int unsigned misalign(int unsigned off, int unsigned size);
    return off + 1 + $urandom % (size - 1);
  endfunction

  protected function void gen_load();
    automatic string mn[5] = '{"lb", "lh", "lw", "lbu", "lhu"};
    automatic logic [2:0] f3s[5] = '{3'b000, 3'b001, 3'b010, 3'b100, 3'b101};
    automatic int unsigned sizes[5] = '{1, 2, 4, 1, 2};
    int unsigned k = $urandom % 5;
    int unsigned off = mem_offset(sizes[k]);
    reg_t rd;
    if (sizes[k] == 4 && off <= 124 && chance(cfg.rvc_pct)) begin
      rd = pick_dest(1'b1);
      emit16(ib_instr_gen_enc::c_lw(rd, RegBase, 7'(off)), "c.lw", rd);
      return;
    end
    if (sizes[k] > 1 && chance(cfg.misaligned_pct)) off = misalign(off, sizes[k]);
    rd = pick_dest(1'b0);
    emit32(ib_instr_gen_enc::i_type(12'(off), RegBase, f3s[k], rd, ib_riscv_pkg::OPC_LOAD), mn[k],
           rd);
  endfunction

  protected function void gen_store();
    automatic string mn[3] = '{"sb", "sh", "sw"};
    int unsigned k = $urandom % 3;
    int unsigned size = 1 << k;
    int unsigned off = mem_offset(size);
    if (size == 4 && off <= 124 && chance(cfg.rvc_pct)) begin
      emit16(ib_instr_gen_enc::c_sw(pick_src(1'b1), RegBase, 7'(off)), "c.sw", 5'd0);
      return;
    end
    if (size > 1 && chance(cfg.misaligned_pct)) off = misalign(off, size);
    emit32(ib_instr_gen_enc::s_type(
           12'(off), pick_src(1'b0), RegBase, 3'(k), ib_riscv_pkg::OPC_STORE), mn[k], 5'd0);
  endfunction

  // Reads and writes of mscratch (the prologue set it), and of mepc, mcause and mtval (the
  // handler reads mepc only after a trap wrote it), register and immediate forms.
  protected function void gen_csr();
    automatic logic [11:0] csrs[4] = '{ib_riscv_pkg::CSR_MSCRATCH, ib_riscv_pkg::CSR_MEPC,
                                       ib_riscv_pkg::CSR_MCAUSE, ib_riscv_pkg::CSR_MTVAL};
    logic [11:0] csr = ($urandom % 2 == 0) ? csrs[0] : csrs[$urandom%4];
    automatic string mn[6] = '{"csrrw", "csrrs", "csrrc", "csrrwi", "csrrsi", "csrrci"};
    automatic logic [2:0] f3s[6] = '{3'b001, 3'b010, 3'b011, 3'b101, 3'b110, 3'b111};
    int unsigned k = $urandom % 6;
    reg_t rd = ($urandom % 4 == 0) ? 5'd0 : pick_dest(1'b0);
    logic [4:0] src = (k < 3) ? pick_src(1'b0) : 5'($urandom);
    emit_csr(f3s[k], mn[k], rd, src, csr);
  endfunction

  // Code written at run time: auipc, the new instruction's bits into a register, two halfword
  // stores into the slot seven instructions on (any alignment), fence.i, then the slot, which
  // holds an xori in the image and an OP instruction after the stores. A core that ran the
  // stale bits would disagree with the model (which fetches from its memory).
  protected function void gen_smc();
    automatic logic [2:0] f3s[4] = '{3'b000, 3'b100, 3'b110, 3'b111};
    automatic logic [6:0] f7s[4] = '{7'b000_0000, 7'b000_0000, 7'b000_0000, 7'b000_0000};
    reg_t rt = pick_dest(1'b0);
    reg_t rv;
    reg_t rd;
    logic [31:0] bits;
    int unsigned k = $urandom % 4;
    do rv = pick_dest(1'b0); while (rv == rt);
    rd = pick_dest(1'b0);
    bits = ib_instr_gen_enc::r_type(f7s[k], pick_src(1'b0), pick_src(1'b0), f3s[k], rd,
                                    ib_riscv_pkg::OPC_OP);
    emit32(ib_instr_gen_enc::u_type(20'd0, rt, ib_riscv_pkg::OPC_AUIPC), "auipc", rt);
    emit_li(rv, bits);
    emit32(ib_instr_gen_enc::s_type(12'd28, rv, rt, 3'b001, ib_riscv_pkg::OPC_STORE), "sh", 5'd0);
    emit_op_imm(12'd16, 3'b101, "srli", rv, rv);
    emit32(ib_instr_gen_enc::s_type(12'd30, rv, rt, 3'b001, ib_riscv_pkg::OPC_STORE), "sh", 5'd0);
    emit32(32'h0000_100f, "fence.i", 5'd0);
    emit_op_imm(12'($urandom), 3'b100, "xori", rd, pick_src(1'b0));
  endfunction

  // One ALU, bitmanip, Zicond, multiply or divide instruction inside an item (no control
  // transfer, no memory access).
  protected function void gen_spacer();
    pick = $urandom % 5;
    case (pick)
      0: gen_alu();
      1: gen_bitmanip();
      2: gen_zicond();
      3: gen_mul();
      default: gen_div();
    endcase
  endfunction

  // Atomics on a word of the scratch region (address register set by the item's first
  // instruction, then up to two spacer instructions): an AMO, or lr.w, up to two spacers, sc.w
  // to the same word (it succeeds unless something broke the reservation), or a lone sc.w (it
  // fails: no reservation, or the previous pair's reservation was used); or an AMO alone on
  // the region's first word.
  protected function void gen_amo();
    automatic logic [4:0] f5s[9] = '{5'b00001, 5'b00000, 5'b00100, 5'b01100, 5'b01000, 5'b10000,
                                     5'b10100, 5'b11000, 5'b11100};
    automatic string mn[9] = '{"amoswap.w", "amoadd.w", "amoxor.w", "amoand.w", "amoor.w",
                               "amomin.w", "amomax.w", "amominu.w", "amomaxu.w"};
    reg_t rt = pick_dest(1'b0);
    reg_t rd;
    int unsigned off = mem_offset(4);
    // One in four: an AMO alone on the region's first word (base x8), so that any class may
    // precede it.
    if ($urandom % 4 == 0) begin
      automatic int unsigned k = $urandom % 9;
      rd = pick_dest(1'b0);
      emit32(ib_instr_gen_enc::r_type(
             {f5s[k], 2'b00}, pick_src(1'b0), RegBase, 3'b010, rd, ib_riscv_pkg::OPC_AMO), mn[k],
             rd);
      return;
    end
    emit_op_imm(12'(off), ib_riscv_pkg::F3_ADD, "addi", rt, RegBase);
    forbid_rd = rt;
    // Up to two instructions of other classes, so that the atomic may pair in slot 1.
    repeat ($urandom % 3) gen_spacer();
    pick = $urandom % 4;
    case (pick)
      0, 1: begin
        automatic int unsigned k = $urandom % 9;
        rd = pick_dest(1'b0);
        emit32(ib_instr_gen_enc::r_type(
               {f5s[k], 2'b00}, pick_src(1'b0), rt, 3'b010, rd, ib_riscv_pkg::OPC_AMO), mn[k], rd);
      end
      2: begin
        rd = pick_dest(1'b0);
        emit32(ib_instr_gen_enc::r_type(
               {5'b00010, 2'b00}, 5'd0, rt, 3'b010, rd, ib_riscv_pkg::OPC_AMO), "lr.w", rd);
        repeat ($urandom % 3) gen_spacer();
        rd = pick_dest(1'b0);
        emit32(ib_instr_gen_enc::r_type(
               {5'b00011, 2'b00}, pick_src(1'b0), rt, 3'b010, rd, ib_riscv_pkg::OPC_AMO), "sc.w",
               rd);
      end
      default: begin
        rd = pick_dest(1'b0);
        emit32(ib_instr_gen_enc::r_type(
               {5'b00011, 2'b00}, pick_src(1'b0), rt, 3'b010, rd, ib_riscv_pkg::OPC_AMO), "sc.w",
               rd);
      end
    endcase
    forbid_rd = 5'd0;
  endfunction

  // A load from the ITCM: auipc, then a load at a small positive offset from it (the program's
  // own bits, or the zeroed ITCM past its end).
  protected function void gen_itcm_load();
    automatic string mn[5] = '{"lb", "lh", "lw", "lbu", "lhu"};
    automatic logic [2:0] f3s[5] = '{3'b000, 3'b001, 3'b010, 3'b100, 3'b101};
    automatic int unsigned sizes[5] = '{1, 2, 4, 1, 2};
    int unsigned k = $urandom % 5;
    int unsigned off = ($urandom % 256) & ~(sizes[k] - 1);
    reg_t rt = pick_dest(1'b0);
    reg_t rd = pick_dest(1'b0);
    emit32(ib_instr_gen_enc::u_type(20'd0, rt, ib_riscv_pkg::OPC_AUIPC), "auipc", rt);
    emit32(ib_instr_gen_enc::i_type(12'(off), rt, f3s[k], rd, ib_riscv_pkg::OPC_LOAD), mn[k], rd);
  endfunction

  // Two accesses through different base registers to overlapping bytes of the scratch region:
  // the item sets a base register rb = x8 + an aligned offset, stores through rb, then loads
  // bytes that overlap the store (all of them or part) through x8 and through rb, with up to
  // one spacer between (it does not write rb). Aligned, so nothing traps.
  protected function void gen_mem_hazard();
    automatic string smn[3] = '{"sb", "sh", "sw"};
    automatic string lmn[5] = '{"lb", "lh", "lw", "lbu", "lhu"};
    automatic logic [2:0] lf3s[5] = '{3'b000, 3'b001, 3'b010, 3'b100, 3'b101};
    automatic int unsigned lsizes[5] = '{1, 2, 4, 1, 2};
    reg_t rb;
    reg_t rd;
    int unsigned base_off;
    int unsigned ss;
    int unsigned soff;
    int unsigned k;
    int unsigned loff;
    if (cfg.mem_region_bytes < 8) return;
    rb = pick_dest(1'b0);
    base_off = ($urandom % (cfg.mem_region_bytes - 4)) & ~32'h3;
    emit_op_imm(12'(base_off), ib_riscv_pkg::F3_ADD, "addi", rb, RegBase);
    ss = $urandom % 3;
    soff = ($urandom % 4) & ~((1 << ss) - 1);
    emit32(ib_instr_gen_enc::s_type(12'(soff), pick_src(1'b0), rb, 3'(ss), ib_riscv_pkg::OPC_STORE),
           smn[ss], 5'd0);
    forbid_rd = rb;
    if ($urandom % 2 == 0) gen_spacer();
    // A load through x8 that overlaps the stored bytes (the same word, any size and lane).
    k = $urandom % 5;
    loff = base_off + (($urandom % 4) & ~(lsizes[k] - 1));
    rd = pick_dest(1'b0);
    emit32(ib_instr_gen_enc::i_type(12'(loff), RegBase, lf3s[k], rd, ib_riscv_pkg::OPC_LOAD),
           lmn[k], rd);
    // And one through rb, which may be the last use of rb.
    forbid_rd = 5'd0;
    k = $urandom % 5;
    loff = ($urandom % 4) & ~(lsizes[k] - 1);
    rd = pick_dest(1'b0);
    emit32(ib_instr_gen_enc::i_type(12'(loff), rb, lf3s[k], rd, ib_riscv_pkg::OPC_LOAD), lmn[k],
           rd);
  endfunction

  // An access over the AXI data master (lui of the address's upper bits into the item's own
  // register first). Uncached memory: a load or store inside its first AxiScratchBytes.
  // Memory: the lines at offsets 0 and 32 of AxiConflictGroups groups AxiSetStride apart,
  // which fall into two sets in every configuration, so that accesses conflict, evict and write
  // back; one Memory access in three is an AMO, an LR/SC pair on one word, a cbo.clean or a
  // cbo.flush (not cbo.inval: the reference model keeps the data that it would drop).
  localparam int unsigned AxiConflictGroups = 6;
  localparam int unsigned AxiSetStride = 32'h2000;
  protected function void gen_axi_mem();
    automatic string lmn[5] = '{"lb", "lh", "lw", "lbu", "lhu"};
    automatic logic [2:0] lf3s[5] = '{3'b000, 3'b001, 3'b010, 3'b100, 3'b101};
    automatic int unsigned lsizes[5] = '{1, 2, 4, 1, 2};
    automatic string smn[3] = '{"sb", "sh", "sw"};
    reg_t rt = pick_dest(1'b0);
    reg_t rd;
    int unsigned k;
    int unsigned off;
    bit [31:0] region;
    bit cached;
    cached = $urandom % 2 == 0;
    if (cached) begin
      region = MemBase + ($urandom % AxiConflictGroups) * AxiSetStride;
      off = $urandom % 64;
    end else begin
      region = UncachedBase;
      off = $urandom % AxiScratchBytes;
    end
    emit32(ib_instr_gen_enc::u_type(region[31:12], rt, ib_riscv_pkg::OPC_LUI), "lui", rt);
    if (cached && $urandom % 3 == 0) begin
      gen_axi_atomic(rt, off & ~32'd3);
      return;
    end
    if ($urandom % 2 == 0) begin
      k = $urandom % 5;
      off = off & ~(lsizes[k] - 1);
      do rd = pick_dest(1'b0); while (rd == rt);
      emit32(ib_instr_gen_enc::i_type(12'(off), rt, lf3s[k], rd, ib_riscv_pkg::OPC_LOAD), lmn[k],
             rd);
    end else begin
      k = $urandom % 3;
      off = off & ~((1 << k) - 1);
      emit32(ib_instr_gen_enc::s_type(12'(off), pick_src(1'b0), rt, 3'(k), ib_riscv_pkg::OPC_STORE),
             smn[k], 5'd0);
    end
  endfunction

  // An AMO, an LR/SC pair or a cbo.clean/cbo.flush at rt + off in Memory (addi into rt first).
  protected function void gen_axi_atomic(reg_t rt, int unsigned off);
    automatic logic [4:0] f5s[9] = '{5'b00001, 5'b00000, 5'b00100, 5'b01100, 5'b01000, 5'b10000,
                                     5'b10100, 5'b11000, 5'b11100};
    automatic string mn[9] = '{"amoswap.w", "amoadd.w", "amoxor.w", "amoand.w", "amoor.w",
                               "amomin.w", "amomax.w", "amominu.w", "amomaxu.w"};
    reg_t rd;
    int unsigned k;
    emit_op_imm(12'(off), ib_riscv_pkg::F3_ADD, "addi", rt, rt);
    forbid_rd = rt;
    pick = $urandom % 4;
    case (pick)
      0: begin
        k = $urandom % 9;
        rd = pick_dest(1'b0);
        emit32(ib_instr_gen_enc::r_type(
               {f5s[k], 2'b00}, pick_src(1'b0), rt, 3'b010, rd, ib_riscv_pkg::OPC_AMO), mn[k], rd);
      end
      1: begin
        rd = pick_dest(1'b0);
        emit32(ib_instr_gen_enc::r_type(
               {5'b00010, 2'b00}, 5'd0, rt, 3'b010, rd, ib_riscv_pkg::OPC_AMO), "lr.w", rd);
        rd = pick_dest(1'b0);
        emit32(ib_instr_gen_enc::r_type(
               {5'b00011, 2'b00}, pick_src(1'b0), rt, 3'b010, rd, ib_riscv_pkg::OPC_AMO), "sc.w",
               rd);
      end
      2: begin
        emit32(ib_instr_gen_enc::i_type(12'd1, rt, 3'b010, 5'd0, ib_riscv_pkg::OPC_MISC_MEM),
               "cbo.clean", 5'd0);
      end
      default: begin
        emit32(ib_instr_gen_enc::i_type(12'd2, rt, 3'b010, 5'd0, ib_riscv_pkg::OPC_MISC_MEM),
               "cbo.flush", 5'd0);
      end
    endcase
    forbid_rd = 5'd0;
  endfunction

  // A load or store on the peripheral port, in the read-back words at PeriphScratch (lui of
  // the window base into the item's own address register first); one in three is a store
  // followed by a load of the word it wrote, which the peripheral agent reads back. With
  // periph_err_pct, that share of the plain stores goes to the error words at PeriphErr.
  protected function void gen_periph();
    automatic string lmn[5] = '{"lb", "lh", "lw", "lbu", "lhu"};
    automatic logic [2:0] lf3s[5] = '{3'b000, 3'b001, 3'b010, 3'b100, 3'b101};
    automatic int unsigned lsizes[5] = '{1, 2, 4, 1, 2};
    automatic string smn[3] = '{"sb", "sh", "sw"};
    reg_t rt = pick_dest(1'b0);
    reg_t rd;
    int unsigned k;
    int unsigned off;
    emit32(ib_instr_gen_enc::u_type(PeriphBase[31:12], rt, ib_riscv_pkg::OPC_LUI), "lui", rt);
    pick = $urandom % 3;
    if (pick == 2) begin
      k = $urandom % 3;
      off = PeriphScratch + (($urandom % PeriphScratchBytes) & ~32'h3);
      emit32(ib_instr_gen_enc::s_type(12'(off), pick_src(1'b0), rt, 3'(k), ib_riscv_pkg::OPC_STORE),
             smn[k], 5'd0);
      k = $urandom % 5;
      do rd = pick_dest(1'b0); while (rd == rt);
      emit32(ib_instr_gen_enc::i_type(12'(off), rt, lf3s[k], rd, ib_riscv_pkg::OPC_LOAD), lmn[k],
             rd);
    end else if (pick == 0) begin
      k = $urandom % 5;
      off = PeriphScratch + (($urandom % PeriphScratchBytes) & ~(lsizes[k] - 1));
      do rd = pick_dest(1'b0); while (rd == rt);
      emit32(ib_instr_gen_enc::i_type(12'(off), rt, lf3s[k], rd, ib_riscv_pkg::OPC_LOAD), lmn[k],
             rd);
    end else begin
      k = $urandom % 3;
      off = PeriphScratch + (($urandom % PeriphScratchBytes) & ~((1 << k) - 1));
      // A store into an error word is posted: it retires, and the port answers it with err,
      // which the load-store unit reports as an error event. No load reads those words.
      // The offset is above 2047: the address register takes the next 4 KiB page and the
      // 12-bit offset wraps below it.
      if (cfg.periph_err_pct != 0 && chance(cfg.periph_err_pct)) begin
        emit32(ib_instr_gen_enc::u_type(PeriphBase[31:12] + 20'd1, rt, ib_riscv_pkg::OPC_LUI),
               "lui", rt);
        off = PeriphErr + (($urandom % PeriphErrBytes) & ~((1 << k) - 1));
      end
      emit32(ib_instr_gen_enc::s_type(12'(off), pick_src(1'b0), rt, 3'(k), ib_riscv_pkg::OPC_STORE),
             smn[k], 5'd0);
    end
  endfunction

  // An instruction that traps, skipped by the handler: the all-zero halfword, a write of the
  // read-only cycle CSR (unimp), a custom-0 opcode, an OP encoding with an undefined funct7, a
  // read of sstatus (no supervisor mode), ecall, ebreak, c.ebreak, a load or a store where
  // nothing is mapped. Mnemonic "illegal" for
  // the encodings the disassembler does not know.
  protected function void gen_trap();
    reg_t rt;
    pick = $urandom % 10;
    case (pick)
      8: begin  // load access fault: no memory at 0x3000_0000 (doc/architecture.rst)
        rt = pick_dest(1'b0);
        emit32(ib_instr_gen_enc::u_type(20'h30000, rt, ib_riscv_pkg::OPC_LUI), "lui", rt);
        emit32(ib_instr_gen_enc::i_type(
               12'($urandom % 512) & 12'hFFC, rt, 3'b010, pick_dest(1'b0), ib_riscv_pkg::OPC_LOAD),
               "lw", 5'd0);
      end
      9: begin  // store access fault
        rt = pick_dest(1'b0);
        emit32(ib_instr_gen_enc::u_type(20'h30000, rt, ib_riscv_pkg::OPC_LUI), "lui", rt);
        emit32(ib_instr_gen_enc::s_type(
               12'($urandom % 512) & 12'hFFC, pick_src(1'b0), rt, 3'b010, ib_riscv_pkg::OPC_STORE),
               "sw", 5'd0);
      end
      0: emit16(16'h0000, "c.unimp", 5'd0);
      1: emit_csr(3'b001, "csrrw", 5'd0, 5'd0, 12'hC00);
      2: emit32({25'($urandom), 7'b000_1011}, "illegal", 5'd0);
      3: emit_op(7'b111_1111, 3'($urandom), "illegal", 5'd0, reg_t'($urandom), reg_t'($urandom));
      4: emit_csr(3'b010, "csrrs", 5'd0, 5'd0, 12'h100);
      5: emit32(32'h0000_0073, "ecall", 5'd0);
      6: emit32(32'h0010_0073, "ebreak", 5'd0);
      default: emit16(16'h9002, "c.ebreak", 5'd0);
    endcase
  endfunction

  // fence (iorw, iorw) or fence.i: both serialize; fence.i refetches after the store buffer
  // drains (the program does not modify itself).
  protected function void gen_fence();
    if ($urandom % 2 == 0) emit32(32'h0ff0_000f, "fence", 5'd0);
    else emit32(32'h0000_100f, "fence.i", 5'd0);
  endfunction
endclass
