// ib_instr_gen_base: the state and the emission helpers of the random instruction-stream
// generator (ib_instr_gen, which describes the program it builds): the instruction record, the
// reserved registers, the program being built, the random helpers (weighted choice, source and
// destination registers that follow the hazard knobs) and the emission of one instruction or
// of the base-ISA building blocks (OP, OP-IMM, li, CSR).
class ib_instr_gen_base;
  typedef logic [4:0] reg_t;
  typedef enum int {
    FixNone,     // no offset to fill in
    FixB,        // B-type branch to the target
    FixCb,       // c.beqz / c.bnez to the target
    FixJ,        // jal to the target
    FixCj,       // c.j / c.jal to the target
    FixPcrelHi,  // auipc: upper part of target - own pc
    FixPcrelLo   // addi / jalr: lower part of target - pc of the auipc at index base
  } fix_e;
  typedef struct {
    logic [31:0] bits;
    int unsigned len;          // bytes: 2, 4, or 0 for an alignment pad left out
    string       mnemonic;     // as the GNU disassembler names it without aliases
    fix_e        fix;
    int          from_item;    // item of this instruction
    int          target_item;  // forward target item (resolved in finalize), or -1
    int          target_instr; // or a target instruction index, or -1
    int          base;         // index of the auipc of a FixPcrelLo
    bit          pad;          // alignment pad before the trap handler
  } instr_t;

  localparam reg_t RegBase = 5'd8;  // DTCM scratch region base pointer
  localparam reg_t RegLoop = 5'd9;  // loop counter
  localparam reg_t RegTrap0 = 5'd30;  // trap handler and epilogue scratch
  localparam reg_t RegTrap1 = 5'd31;
  localparam reg_t RegRa = 5'd1;
  // Peripheral window: the read-back words used by gen_periph (clear of the console, the
  // counter and the measurement registers of the test bench's peripheral model)
  localparam bit [31:0] PeriphBase = 32'h4000_0000;
  localparam int unsigned PeriphScratch = 32'h400;
  localparam int unsigned PeriphScratchBytes = 32'h400;
  // The peripheral model's error words (ib_periph_agent): every access answered with err
  localparam int unsigned PeriphErr = 32'hD00;
  localparam int unsigned PeriphErrBytes = 32'h10;
  // Memory and Uncached memory (gen_axi_mem): the first AxiScratchBytes of each region
  localparam bit [31:0] MemBase = 32'h8000_0000;
  localparam bit [31:0] UncachedBase = 32'hC000_0000;
  localparam int unsigned AxiScratchBytes = 32'h400;

  ib_instr_gen_cfg cfg;
  bit [31:0]       start_addr;
  instr_t          instrs[$];            // the program, in order
  int              item_first[$];        // first instruction of each item
  int              item_region[$];       // loop of each item, -1 outside loops
  bit [31:0]       instr_pc[$];          // after finalize()
  logic [15:0]     halfwords[$];         // the program as little-endian halfwords
  int              epilogue_item;
  int              handler_instr;

  // Generation state
  protected reg_t        dest_hist[4];   // destinations of the last four instructions
  protected int          cur_item;
  protected int          cur_region;
  protected int          num_loops;
  protected int unsigned mem_cursor;
  protected reg_t        forbid_rd;      // not written inside a call body (x1)
  protected int unsigned pick;           // a random choice, drawn once before a case

  function new(ib_instr_gen_cfg knobs, bit [31:0] start);
    cfg = knobs;
    start_addr = start;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Random helpers
  // ---------------------------------------------------------------------------------------------
  protected function bit chance(int unsigned pct);
    return ($urandom % 100) < pct;
  endfunction

  protected function int unsigned pick_weighted(int unsigned w[]);
    int unsigned total = 0;
    int unsigned r;
    foreach (w[i]) total += w[i];
    if (total == 0) return 0;
    r = $urandom % total;
    foreach (w[i]) begin
      if (r < w[i]) return i;
      r -= w[i];
    end
    return 0;
  endfunction

  protected function bit writable(reg_t r);
    return r != 0 && r != RegBase && r != RegLoop && r != RegTrap0 && r != RegTrap1 &&
        r != forbid_rd;
  endfunction

  // A destination register: any writable one, or x10..x15 for compressed forms.
  protected function reg_t pick_dest(bit compressed);
    reg_t r;
    do begin
      r = compressed ? reg_t'(10 + $urandom % 6) : reg_t'($urandom % 32);
    end while (!writable(
      r
    ));
    return r;
  endfunction

  // A source register: a recent destination at a distance drawn from the hazard knobs, or any
  // register (x8..x15 for compressed forms).
  protected function reg_t pick_src(bit compressed);
    if (chance(cfg.hazard_pct)) begin
      automatic int unsigned d = pick_weighted(cfg.w_hazard_dist);
      automatic reg_t r = dest_hist[d];
      if (r != 0 && (!compressed || (r >= 8 && r <= 15))) return r;
    end
    return compressed ? reg_t'(8 + $urandom % 8) : reg_t'($urandom % 32);
  endfunction

  protected function reg_t pick_src_nonzero(bit compressed);
    reg_t r;
    do r = pick_src(compressed); while (r == 0);
    return r;
  endfunction

  protected function logic [5:0] nonzero_imm6();
    logic [5:0] v;
    do v = 6'($urandom); while (v == 0);
    return v;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Emission
  // ---------------------------------------------------------------------------------------------
  protected function void note_dest(reg_t rd);
    dest_hist[3] = dest_hist[2];
    dest_hist[2] = dest_hist[1];
    dest_hist[1] = dest_hist[0];
    dest_hist[0] = rd;
  endfunction

  protected function void emit(logic [31:0] bits, int unsigned len, string mnemonic, reg_t rd,
                               fix_e fix = FixNone, int target_item = -1, int target_instr = -1,
                               int base = -1);
    instr_t in;
    in.bits = bits;
    in.len = len;
    in.mnemonic = mnemonic;
    in.fix = fix;
    in.from_item = cur_item;
    in.target_item = target_item;
    in.target_instr = target_instr;
    in.base = base;
    in.pad = 1'b0;
    instrs.push_back(in);
    note_dest(rd);
  endfunction

  protected function void emit32(logic [31:0] bits, string mnemonic, reg_t rd, fix_e fix = FixNone,
                                 int target_item = -1, int target_instr = -1, int base = -1);
    emit(bits, 4, mnemonic, rd, fix, target_item, target_instr, base);
  endfunction

  protected function void emit16(logic [15:0] bits, string mnemonic, reg_t rd, fix_e fix = FixNone,
                                 int target_item = -1, int target_instr = -1);
    emit({16'h0, bits}, 2, mnemonic, rd, fix, target_item, target_instr);
  endfunction

  protected function void begin_item(int region);
    cur_item = item_first.size();
    item_first.push_back(instrs.size());
    item_region.push_back(region);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Base-ISA building blocks
  // ---------------------------------------------------------------------------------------------
  protected function void emit_op(logic [6:0] funct7, logic [2:0] funct3, string mn, reg_t rd,
                                  reg_t rs1, reg_t rs2);
    emit32(ib_instr_gen_enc::r_type(funct7, rs2, rs1, funct3, rd, ib_riscv_pkg::OPC_OP), mn, rd);
  endfunction

  protected function void emit_op_imm(logic [11:0] imm, logic [2:0] funct3, string mn, reg_t rd,
                                      reg_t rs1);
    emit32(ib_instr_gen_enc::i_type(imm, rs1, funct3, rd, ib_riscv_pkg::OPC_OP_IMM), mn, rd);
  endfunction

  // rd = value, with lui and addi.
  protected function void emit_li(reg_t rd, logic [31:0] value);
    logic [31:0] hi;
    hi = (value + 32'h800) & 32'hFFFF_F000;
    emit32(ib_instr_gen_enc::u_type(hi[31:12], rd, ib_riscv_pkg::OPC_LUI), "lui", rd);
    emit_op_imm(12'(value - hi), ib_riscv_pkg::F3_ADD, "addi", rd, rd);
  endfunction

  protected function void emit_csr(logic [2:0] funct3, string mn, reg_t rd, logic [4:0] rs1,
                                   logic [11:0] csr);
    emit32(ib_instr_gen_enc::i_type(csr, rs1, funct3, rd, ib_riscv_pkg::OPC_SYSTEM), mn, rd);
  endfunction

endclass
