// ib_instr_gen: constrained-random instruction-stream generator for the top-level test bench.
//
// build() writes a program for the ITCM that starts at start_addr: a prologue (DTCM base
// pointer in x8, trap vector, every other register and mscratch set to known values, the
// DTCM scratch region filled), a random body of cfg.num_instrs instructions drawn with
// $urandom from the knobs of ib_instr_gen_cfg, and an epilogue that stores 1 to
// cfg.tohost_addr and loops forever; a trap handler follows (mepc += instruction length,
// mret). The body is made of items (one instruction, or a few that must stay together); every
// control transfer goes forward to an item boundary, except the closing branch of a bounded
// loop (counter x9, set by the loop's first item) and the return of a call (jal x1 over a
// jump, a short body that leaves x1 alone, jalr x0 0(x1)). A forward transfer never lands
// inside a loop it is not part of. Loads and stores use base x8 inside the scratch region,
// aligned except a few deliberate misaligned ones that trap; items of several instructions add
// accesses through a base register set in the item with loads that overlap a store (address
// hazards between memory operations), atomics and LR/SC there, ITCM loads, peripheral-port
// accesses (a load of a word just written among them), accesses to Memory and Uncached memory
// (off by default), traps (illegal encodings, ecall, ebreak, access faults), fences and code
// written at run time (cfg weights). Reserved registers: x8 (base), x9 (loop counter), x30 and
// x31 (trap handler and epilogue); nothing else writes them. The class hierarchy, one file
// each: ib_instr_gen_base (state, helpers, emission), ib_instr_gen_ops (instruction classes),
// ib_instr_gen_flow (control transfers), ib_instr_gen (program structure, layout, output).
// Results: halfwords (the program), get_words(), write_hex(), write_asm() (".insn" lines for
// the GNU assembler) and the expected mnemonic of each instruction (check_disassembly()).
class ib_instr_gen extends ib_instr_gen_flow;
  function new(ib_instr_gen_cfg knobs, bit [31:0] start);
    super.new(knobs, start);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Program structure
  // ---------------------------------------------------------------------------------------------
  protected function void gen_prologue();
    reg_t r;
    logic [31:0] v;
    automatic logic [31:0] special[6] = '{32'h0, 32'hFFFF_FFFF, 32'h8000_0000, 32'h7FFF_FFFF,
                                          32'h1, 32'h0000_FFFF};
    int handler_auipc;
    begin_item(-1);
    emit_li(RegBase, cfg.mem_base);
    // mtvec = handler (direct mode; the handler is 4-byte aligned).
    handler_auipc = instrs.size();
    emit32(ib_instr_gen_enc::u_type(20'd0, RegTrap0, ib_riscv_pkg::OPC_AUIPC), "auipc", RegTrap0,
           FixPcrelHi);
    emit_op_imm(12'd0, ib_riscv_pkg::F3_ADD, "addi", RegTrap0, RegTrap0);
    instrs[$].fix = FixPcrelLo;
    instrs[$].base = handler_auipc;
    emit_csr(3'b001, "csrrw", 5'd0, RegTrap0, ib_riscv_pkg::CSR_MTVEC);
    // mnstatus.NMIE (Smrnmi) resets to 0: set it, so that exceptions and interrupts go to mtvec
    // (csrrsi x0, mnstatus, 8).
    emit_csr(3'b110, "csrrsi", 5'd0, 5'd8, 12'h744);
    // The fault collector's NMI for uncorrected events is on at reset (doc/fault.rst); a program
    // with peripheral error answers masks it (NMI_EN = FATAL | WDT): the model has no fault NMI.
    if (cfg.periph_err_pct != 0) begin
      emit_li(RegTrap0, ib_pkg::SysRegBase + 32'h0000_2008);
      emit_li(RegTrap1, 32'hC);
      emit32(ib_instr_gen_enc::s_type(12'd0, RegTrap1, RegTrap0, 3'b010, ib_riscv_pkg::OPC_STORE),
             "sw", 5'd0);
    end
    // Every other register gets a known value: random or a corner value for the divider.
    for (int i = 1; i < 32; i++) begin
      r = reg_t'(i);
      if (r == RegBase || r == RegTrap0 || r == RegTrap1) continue;
      v = ($urandom % 3 == 0) ? special[$urandom%6] : $urandom;
      emit_li(r, v);
    end
    // x31 too: the body may read it (the register file is not reset); the handler and the
    // epilogue are its only writers.
    emit_li(RegTrap1, $urandom);
    emit_csr(3'b001, "csrrw", 5'd0, reg_t'(10 + $urandom % 6), ib_riscv_pkg::CSR_MSCRATCH);
    // Fill the scratch region so that loads read defined data.
    for (int unsigned off = 0; off < cfg.mem_region_bytes; off += 4) begin
      emit32(ib_instr_gen_enc::s_type(
             12'(off), reg_t'(1 + $urandom % 7), RegBase, 3'b010, ib_riscv_pkg::OPC_STORE), "sw",
             5'd0);
    end
    foreach (dest_hist[i]) dest_hist[i] = 5'd0;
  endfunction

  protected function void gen_epilogue();
    epilogue_item = item_first.size();
    begin_item(-1);
    // With Memory accesses: fence.i runs a whole D-cache clean, so that the memory image holds
    // every store for the end-of-test comparison.
    if (cfg.w_axi_mem != 0) emit32(32'h0000_100f, "fence.i", 5'd0);
    emit_li(RegTrap0, cfg.tohost_addr);
    emit_op_imm(12'd1, ib_riscv_pkg::F3_ADD, "addi", RegTrap1, 5'd0);
    emit32(ib_instr_gen_enc::s_type(12'd0, RegTrap1, RegTrap0, 3'b010, ib_riscv_pkg::OPC_STORE),
           "sw", 5'd0);
    emit32(ib_instr_gen_enc::j_type(21'd0, 5'd0, ib_riscv_pkg::OPC_JAL), "jal", 5'd0);
  endfunction

  // Skips the trapping instruction: mepc += 2 or 4 by the low bits of its first halfword.
  protected function void gen_handler();
    begin_item(-1);
    emit16(ib_instr_gen_enc::c_nop(), "c.addi", 5'd0);  // c.nop, c.addi x0, 0 to objdump
    instrs[$].pad = 1'b1;
    handler_instr = instrs.size();
    emit_csr(3'b010, "csrrs", RegTrap0, 5'd0, ib_riscv_pkg::CSR_MEPC);
    emit32(ib_instr_gen_enc::i_type(12'd0, RegTrap0, 3'b101, RegTrap1, ib_riscv_pkg::OPC_LOAD),
           "lhu", RegTrap1);
    emit_op_imm(12'd3, 3'b111, "andi", RegTrap1, RegTrap1);
    emit_op_imm(12'hFFD, ib_riscv_pkg::F3_ADD, "addi", RegTrap1, RegTrap1);
    emit_op_imm(12'd2, ib_riscv_pkg::F3_ADD, "addi", RegTrap0, RegTrap0);
    emit32(ib_instr_gen_enc::b_type(13'd8, 5'd0, RegTrap1, 3'b001, ib_riscv_pkg::OPC_BRANCH), "bne",
           5'd0);
    emit_op_imm(12'd2, ib_riscv_pkg::F3_ADD, "addi", RegTrap0, RegTrap0);
    emit_csr(3'b001, "csrrw", 5'd0, RegTrap0, ib_riscv_pkg::CSR_MEPC);
    emit32(ib_riscv_pkg::INSTR_MRET, "mret", 5'd0);
  endfunction

  protected function void gen_body();
    int unsigned ctrl_w[2];
    int unsigned cls_w[16];
    int unsigned loop_left = 0;
    int          loop_body_first = 0;
    int unsigned n_start;
    ctrl_w = '{cfg.w_branch, cfg.w_jump};
    cls_w = '{cfg.w_alu, cfg.w_bitmanip, cfg.w_zicond, cfg.w_mul, cfg.w_div, cfg.w_load,
              cfg.w_store, cfg.w_csr, cfg.w_trap, cfg.w_fence, cfg.w_amo, cfg.w_itcm_load,
              cfg.w_periph, cfg.w_smc, cfg.w_mem_hazard, cfg.w_axi_mem};
    n_start = instrs.size();
    cur_region = -1;
    // The last loop is closed even when the instruction count is reached inside it.
    while (instrs.size() - n_start < cfg.num_instrs || loop_left != 0) begin
      // A bounded loop: its first item sets the counter, its last counts down and closes.
      if (loop_left == 0 && chance(
          cfg.loop_pct
        ) && instrs.size() - n_start + 8 < cfg.num_instrs) begin
        begin_item(-1);
        if (chance(cfg.rvc_pct)) begin
          emit16(ib_instr_gen_enc::c_li(RegLoop, 6'(2 + $urandom % (cfg.loop_max_iter - 1))),
                 "c.li", RegLoop);
        end else begin
          emit_op_imm(12'(2 + $urandom % (cfg.loop_max_iter - 1)), ib_riscv_pkg::F3_ADD, "addi",
                      RegLoop, 5'd0);
        end
        num_loops++;
        cur_region = num_loops;
        loop_left = 3 + $urandom % 10;
        loop_body_first = item_first.size();
      end
      begin_item(cur_region);
      if (chance(cfg.branch_density_pct)) begin
        if (pick_weighted(ctrl_w) == 0) gen_branch();
        else gen_jump();
      end else begin
        pick = pick_weighted(cls_w);
        case (pick)
          0: gen_alu();
          1: gen_bitmanip();
          2: gen_zicond();
          3: gen_mul();
          4: gen_div();
          5: gen_load();
          6: gen_store();
          7: gen_csr();
          8: gen_trap();
          9: gen_fence();
          10: gen_amo();
          11: gen_itcm_load();
          12: gen_periph();
          13: gen_smc();
          14: gen_mem_hazard();
          default: gen_axi_mem();
        endcase
      end
      if (loop_left != 0) begin
        loop_left--;
        if (loop_left == 0) begin
          begin_item(cur_region);
          if (chance(cfg.rvc_pct)) begin
            emit16(ib_instr_gen_enc::c_addi(RegLoop, 6'h3F), "c.addi", RegLoop);
            emit16(ib_instr_gen_enc::c_bnez(RegLoop, 9'd0), "c.bnez", 5'd0, FixCb, -1,
                   item_first[loop_body_first]);
          end else begin
            emit_op_imm(12'hFFF, ib_riscv_pkg::F3_ADD, "addi", RegLoop, RegLoop);
            emit32(ib_instr_gen_enc::b_type(13'd0, 5'd0, RegLoop, 3'b001, ib_riscv_pkg::OPC_BRANCH),
                   "bne", 5'd0, FixB, -1, item_first[loop_body_first]);
          end
          cur_region = -1;
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Layout and offsets
  // ---------------------------------------------------------------------------------------------
  // The first item at or after t that is outside every loop or in the loop of from_item.
  protected function int resolve_item(int from_item, int t);
    if (t > epilogue_item) t = epilogue_item;
    while (item_region[t] != -1 && item_region[t] != item_region[from_item]) t++;
    return t;
  endfunction

  protected function bit [31:0] target_pc(int i);
    if (instrs[i].target_instr >= 0) return instr_pc[instrs[i].target_instr];
    if (instrs[i].target_item >= 0) return instr_pc[item_first[instrs[i].target_item]];
    return instr_pc[handler_instr];  // the prologue's mtvec set-up
  endfunction

  protected function void layout();
    bit [31:0] pc = start_addr;
    instr_pc.delete();
    foreach (instrs[i]) begin
      if (instrs[i].pad) instrs[i].len = (pc[1] == 1'b1) ? 2 : 0;
      instr_pc.push_back(pc);
      pc += instrs[i].len;
    end
  endfunction

  // Compressed transfers out of range become their 32-bit forms; repeat until stable.
  protected function bit widen_out_of_range();
    bit changed = 1'b0;
    int off;
    foreach (instrs[i]) begin
      off = int'(target_pc(i) - instr_pc[i]);
      if (instrs[i].fix == FixCb && (off < -256 || off > 254)) begin
        instrs[i].bits = ib_instr_gen_enc::b_type(13'd0, 5'd0, reg_t'({2'b01, instrs[i].bits[9:7]}),
                                                  {2'b00, instrs[i].bits[13]},
                                                  ib_riscv_pkg::OPC_BRANCH);
        instrs[i].mnemonic = instrs[i].bits[12] ? "bne" : "beq";
        instrs[i].len = 4;
        instrs[i].fix = FixB;
        changed = 1'b1;
      end else if (instrs[i].fix == FixCj && (off < -2048 || off > 2046)) begin
        instrs[i].mnemonic = "jal";
        instrs[i].bits = ib_instr_gen_enc::j_type(21'd0, instrs[i].bits[15] ? 5'd0 : RegRa,
                                                  ib_riscv_pkg::OPC_JAL);
        instrs[i].len = 4;
        instrs[i].fix = FixJ;
        changed = 1'b1;
      end
    end
    return changed;
  endfunction

  protected function void apply_offsets();
    int          off;
    logic [31:0] pcrel;
    logic [31:0] hi;
    logic [31:0] b;
    foreach (instrs[i]) begin
      b = instrs[i].bits;
      off = int'(target_pc(i) - instr_pc[i]);
      case (instrs[i].fix)
        FixB: begin
          if (off < -4096 || off > 4094) $fatal(1, "ib_instr_gen: branch offset %0d", off);
          b = ib_instr_gen_enc::b_type(13'(off), b[24:20], b[19:15], b[14:12], b[6:0]);
        end
        FixCb: b = {16'h0, ib_instr_gen_enc::cb_branch(b[15:13], 9'(off),
                                                       reg_t'({2'b01, b[9:7]}), b[1:0])};
        FixJ: b = ib_instr_gen_enc::j_type(21'(off), b[11:7], b[6:0]);
        FixCj: b = {16'h0, ib_instr_gen_enc::cj(b[15:13], 12'(off), b[1:0])};
        FixPcrelHi: begin
          hi = (32'(off) + 32'h800) & 32'hFFFF_F000;
          b = ib_instr_gen_enc::u_type(hi[31:12], b[11:7], b[6:0]);
        end
        FixPcrelLo: begin
          pcrel = target_pc(i) - instr_pc[instrs[i].base];
          hi = (pcrel + 32'h800) & 32'hFFFF_F000;
          b = ib_instr_gen_enc::i_type(12'(pcrel - hi), b[19:15], b[14:12], b[11:7], b[6:0]);
        end
        default: ;
      endcase
      instrs[i].bits = b;
    end
  endfunction

  protected function void finalize();
    foreach (instrs[i]) begin
      if (instrs[i].target_item >= 0 && instrs[i].fix inside {FixB, FixCb, FixJ, FixCj,
                                                              FixPcrelHi, FixPcrelLo}) begin
        instrs[i].target_item = resolve_item(instrs[i].from_item, instrs[i].target_item);
      end
    end
    // The jump over a call body may point past the last body instruction: the epilogue.
    do layout(); while (widen_out_of_range());
    apply_offsets();
    halfwords.delete();
    foreach (instrs[i]) begin
      if (instrs[i].len >= 2) halfwords.push_back(instrs[i].bits[15:0]);
      if (instrs[i].len == 4) halfwords.push_back(instrs[i].bits[31:16]);
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Public interface
  // ---------------------------------------------------------------------------------------------
  function void build();
    instrs.delete();
    item_first.delete();
    item_region.delete();
    num_loops = 0;
    mem_cursor = 0;
    forbid_rd = 5'd0;
    cur_region = -1;
    gen_prologue();
    gen_body();
    gen_epilogue();
    gen_handler();
    finalize();
  endfunction

  // 32-bit little-endian words from start_addr (an odd halfword count ends in c.nop).
  function void get_words(ref logic [31:0] words[$]);
    words.delete();
    for (int i = 0; i < halfwords.size(); i += 2) begin
      words.push_back({(i + 1 < halfwords.size()) ? halfwords[i+1] : 16'h0001, halfwords[i]});
    end
  endfunction

  // One 32-bit word a line, for $readmemh into a memory that starts at start_addr.
  function void write_hex(string path);
    logic [31:0] words[$];
    int fd = $fopen(path, "w");
    if (fd == 0) $fatal(1, "ib_instr_gen: cannot write %s", path);
    get_words(words);
    $fdisplay(fd, "// %0d words from 0x%08h", words.size(), start_addr);
    foreach (words[i]) $fdisplay(fd, "%08h", words[i]);
    $fclose(fd);
  endfunction

  // The program as ".insn" lines for the GNU assembler, with the mnemonic as a comment; with
  // tohost_section also the HTIF tohost and fromhost doublewords in a section ".tohost" (link it
  // at cfg.tohost_addr) for a run on Spike.
  function void write_asm(string path, bit tohost_section = 1'b0);
    int fd = $fopen(path, "w");
    if (fd == 0) $fatal(1, "ib_instr_gen: cannot write %s", path);
    if (tohost_section) begin
      $fdisplay(fd, "  .section .tohost, \"aw\", @progbits\n  .globl tohost\ntohost: .dword 0");
      $fdisplay(fd, "  .globl fromhost\nfromhost: .dword 0");
    end
    $fdisplay(fd, "  .text\n  .globl _start\n_start:");
    foreach (instrs[i]) begin
      if (instrs[i].len == 4)
        $fdisplay(fd, "  .insn 4, 0x%08h  # %s", instrs[i].bits, instrs[i].mnemonic);
      else if (instrs[i].len == 2)
        $fdisplay(fd, "  .insn 2, 0x%04h  # %s", instrs[i].bits[15:0], instrs[i].mnemonic);
    end
    $fclose(fd);
  endfunction

endclass
