// ib_cov_retire: functional coverage of the retire port, one sample per retire-port record pair.
//
// sample(slot0, slot1, issued_together) classifies each slot's raw instruction bits (its own
// decode of the RV32IMAC, Zba/Zbb/Zbs/Zbkb, Zicond and Zicsr encodings, 16- and 32-bit) into an
// instruction class and covers: the class of slot 0 against the class of slot 1 of the records
// that retire in one cycle (cg_pair; an empty slot 1 is class None), and the cause of every
// trap and interrupt by slot (cg_trap). The pairing decision itself is covered at the issue
// stage (ib_cov_issue). Plain crosses only (Verilator ignores binsof), so x_pair also holds
// pairs the pairing rules forbid; dv/scripts/coverage_exclusions.txt excludes those with their
// reason. The results are in the coverage database (read them with verilator_coverage).
class ib_cov_retire;
  typedef enum int {
    ClsNone,      // slot empty
    ClsAlu,
    ClsBitmanip,
    ClsZicond,
    ClsMul,
    ClsDiv,
    ClsLoad,
    ClsStore,     // stores and cbo.clean, cbo.flush, cbo.inval
    ClsAmo,
    ClsBranch,
    ClsJump,
    ClsCsr,
    ClsSystem,    // ecall, ebreak, mret, wfi, fence, fence.i
    ClsOther      // anything else (illegal)
  } cls_e;

  cls_e        cls0;
  cls_e        cls1;
  longint unsigned together;   // cycles in which both slots retired instructions issued together
  bit          trap_valid;
  bit          trap_is_irq;
  int unsigned trap_code;
  bit          trap_slot;

  covergroup cg_pair;
    cp_slot0: coverpoint cls0 {
      bins alu = {ClsAlu};
      bins bitmanip = {ClsBitmanip};
      bins zicond = {ClsZicond};
      bins mul = {ClsMul};
      bins div = {ClsDiv};
      bins load = {ClsLoad};
      bins store = {ClsStore};
      bins amo = {ClsAmo};
      bins branch = {ClsBranch};
      bins jump = {ClsJump};
      bins csr = {ClsCsr};
      bins system = {ClsSystem};
    }
    cp_slot1: coverpoint cls1 {
      bins none = {ClsNone};
      bins alu = {ClsAlu};
      bins bitmanip = {ClsBitmanip};
      bins zicond = {ClsZicond};
      bins mul = {ClsMul};
      bins div = {ClsDiv};
      bins load = {ClsLoad};
      bins store = {ClsStore};
      bins amo = {ClsAmo};
      bins branch = {ClsBranch};
      bins jump = {ClsJump};
      bins csr = {ClsCsr};
      bins system = {ClsSystem};
    }
    x_pair: cross cp_slot0, cp_slot1;
  endgroup

  covergroup cg_trap;
    cp_exception: coverpoint trap_code iff (trap_valid && !trap_is_irq) {
      bins instr_misaligned = {0};
      bins instr_access = {1};
      bins illegal = {2};
      bins breakpoint = {3};
      bins load_misaligned = {4};
      bins load_access = {5};
      bins store_misaligned = {6};
      bins store_access = {7};
      bins ecall_u = {8};
      bins ecall_m = {11};
    }
    cp_interrupt: coverpoint trap_code iff (trap_valid && trap_is_irq) {
      bins nmi = {0};
      bins software = {3};
      bins timer = {7};
      bins external = {11};
      bins platform = {[16 : 1023]};
    }
    cp_slot: coverpoint trap_slot iff (trap_valid) {bins slot0 = {1'b0}; bins slot1 = {1'b1};}
    x_exception_slot: cross cp_exception, cp_slot;
    x_interrupt_slot: cross cp_interrupt, cp_slot;
  endgroup

  function new();
    together = 0;
    cg_pair = new();
    cg_trap = new();
  endfunction

  // Instruction class of a raw instruction (16-bit ones in raw[15:0] with rvc set).
  static function cls_e classify(logic [31:0] raw, bit rvc);
    logic [6:0] opcode = raw[6:0];
    logic [2:0] funct3 = raw[14:12];
    logic [6:0] funct7 = raw[31:25];
    if (rvc) begin
      if (raw[15:0] == 16'h0000) return ClsOther;  // the defined illegal halfword
      case ({
        raw[1:0], raw[15:13]
      })
        5'b00_000: return ClsAlu;      // c.addi4spn
        5'b00_010: return ClsLoad;     // c.lw
        5'b00_110: return ClsStore;    // c.sw
        5'b01_000, 5'b01_010, 5'b01_011, 5'b01_100: return ClsAlu;
        5'b01_001, 5'b01_101: return ClsJump;     // c.jal, c.j
        5'b01_110, 5'b01_111: return ClsBranch;   // c.beqz, c.bnez
        5'b10_000: return ClsAlu;      // c.slli
        5'b10_010: return ClsLoad;     // c.lwsp
        5'b10_110: return ClsStore;    // c.swsp
        5'b10_100: begin
          if (raw[6:2] != 5'd0) return ClsAlu;              // c.mv, c.add
          if (raw[12] && raw[11:7] == 5'd0) return ClsSystem;  // c.ebreak
          return ClsJump;                                      // c.jr, c.jalr
        end
        default: return ClsOther;
      endcase
    end
    case (opcode)
      ib_riscv_pkg::OPC_LUI, ib_riscv_pkg::OPC_AUIPC: return ClsAlu;
      ib_riscv_pkg::OPC_LOAD: return ClsLoad;
      ib_riscv_pkg::OPC_STORE: return ClsStore;
      ib_riscv_pkg::OPC_AMO: return ClsAmo;
      ib_riscv_pkg::OPC_BRANCH: return ClsBranch;
      ib_riscv_pkg::OPC_JAL, ib_riscv_pkg::OPC_JALR: return ClsJump;
      // fence and fence.i are serializing; a cbo (funct3 2) is a memory operation that pairs
      // (doc/backend.rst, pairing classes), a store for its exceptions.
      ib_riscv_pkg::OPC_MISC_MEM: return (funct3 == 3'b010) ? ClsStore : ClsSystem;
      ib_riscv_pkg::OPC_SYSTEM: return (funct3 == 3'b000) ? ClsSystem : ClsCsr;
      ib_riscv_pkg::OPC_OP: begin
        if (funct7 == ib_riscv_pkg::F7_MULDIV) return funct3[2] ? ClsDiv : ClsMul;
        if (funct7 == ib_riscv_pkg::F7_CZERO) return ClsZicond;
        if (funct7 == ib_riscv_pkg::F7_BASE) return ClsAlu;
        if (funct7 == ib_riscv_pkg::F7_SUB_SRA && (funct3 == 3'b000 || funct3 == 3'b101)) begin
          return ClsAlu;   // sub, sra
        end
        return ClsBitmanip;
      end
      ib_riscv_pkg::OPC_OP_IMM: begin
        if (funct3 == 3'b001 && funct7 != ib_riscv_pkg::F7_BASE) return ClsBitmanip;
        if (funct3 == 3'b101 && funct7 != ib_riscv_pkg::F7_BASE &&
            funct7 != ib_riscv_pkg::F7_SUB_SRA) begin
          return ClsBitmanip;
        end
        return ClsAlu;
      end
      default: return ClsOther;
    endcase
  endfunction

  // One retire-port record pair; paired: the two instructions issued in the same cycle.
  function void sample (ib_if_pkg::ib_retire_t slot0, ib_if_pkg::ib_retire_t slot1,
                        bit issued_together);
    if (!slot0.valid) return;
    cls0 = slot0.irq ? ClsNone : classify(slot0.raw, slot0.rvc);
    cls1 = (!slot1.valid || slot1.irq) ? ClsNone : classify(slot1.raw, slot1.rvc);
    if (issued_together && slot1.valid) together++;
    if (!slot0.irq) cg_pair.sample();
    // Traps and interrupts of either slot.
    for (int s = 0; s < 2; s++) begin
      ib_if_pkg::ib_retire_t r = (s == 0) ? slot0 : slot1;
      trap_valid = r.valid && (r.trap || r.irq);
      trap_is_irq = r.irq;
      trap_code = int'(r.cause[30:0]);
      trap_slot = 1'(s);
      if (trap_valid) cg_trap.sample();
    end
  endfunction

endclass
