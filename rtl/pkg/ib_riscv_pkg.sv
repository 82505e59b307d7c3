// ib_riscv_pkg: RISC-V encodings used by Ibadan-CPU.
//
// Opcodes, funct fields, CSR addresses, exception and interrupt causes of RV32IMAC with Zicsr,
// Zifencei, Zba, Zbb, Zbs, Zbkb and Zicond, and the machine/user privileged architecture.
// Names follow the RISC-V unprivileged and privileged specifications.
package ib_riscv_pkg;

  // ---------------------------------------------------------------------------------------------
  // Major opcodes (instr[6:0])
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [6:0] {
    OPC_LOAD     = 7'b000_0011,
    OPC_MISC_MEM = 7'b000_1111,
    OPC_OP_IMM   = 7'b001_0011,
    OPC_AUIPC    = 7'b001_0111,
    OPC_STORE    = 7'b010_0011,
    OPC_AMO      = 7'b010_1111,
    OPC_OP       = 7'b011_0011,
    OPC_LUI      = 7'b011_0111,
    OPC_BRANCH   = 7'b110_0011,
    OPC_JALR     = 7'b110_0111,
    OPC_JAL      = 7'b110_1111,
    OPC_SYSTEM   = 7'b111_0011
  } opcode_e;

  // funct3 of branches
  localparam logic [2:0] F3_BEQ = 3'b000;
  localparam logic [2:0] F3_BNE = 3'b001;
  localparam logic [2:0] F3_BLT = 3'b100;
  localparam logic [2:0] F3_BGE = 3'b101;
  localparam logic [2:0] F3_BLTU = 3'b110;
  localparam logic [2:0] F3_BGEU = 3'b111;
  // funct3 of loads and stores
  localparam logic [2:0] F3_LB = 3'b000;
  localparam logic [2:0] F3_LH = 3'b001;
  localparam logic [2:0] F3_LW = 3'b010;
  localparam logic [2:0] F3_LBU = 3'b100;
  localparam logic [2:0] F3_LHU = 3'b101;
  localparam logic [2:0] F3_SB = 3'b000;
  localparam logic [2:0] F3_SH = 3'b001;
  localparam logic [2:0] F3_SW = 3'b010;
  // funct3 of OP and OP-IMM (base)
  localparam logic [2:0] F3_ADD = 3'b000;  // add, sub, addi, mul
  localparam logic [2:0] F3_SLL = 3'b001;
  localparam logic [2:0] F3_SLT = 3'b010;
  localparam logic [2:0] F3_SLTU = 3'b011;
  localparam logic [2:0] F3_XOR = 3'b100;
  localparam logic [2:0] F3_SR = 3'b101;  // srl, sra
  localparam logic [2:0] F3_OR = 3'b110;
  localparam logic [2:0] F3_AND = 3'b111;
  // funct3 of MISC-MEM
  localparam logic [2:0] F3_FENCE = 3'b000;
  localparam logic [2:0] F3_FENCE_I = 3'b001;
  localparam logic [2:0] F3_CBO = 3'b010;  // Zicbom: imm[11:0] selects the operation
  localparam logic [11:0] CBO_INVAL = 12'h000;
  localparam logic [11:0] CBO_CLEAN = 12'h001;
  localparam logic [11:0] CBO_FLUSH = 12'h002;
  // funct3 of SYSTEM
  localparam logic [2:0] F3_PRIV = 3'b000;  // ecall, ebreak, mret, wfi
  localparam logic [2:0] F3_CSRRW = 3'b001;
  localparam logic [2:0] F3_CSRRS = 3'b010;
  localparam logic [2:0] F3_CSRRC = 3'b011;
  localparam logic [2:0] F3_CSRRWI = 3'b101;
  localparam logic [2:0] F3_CSRRSI = 3'b110;
  localparam logic [2:0] F3_CSRRCI = 3'b111;
  // funct3 of AMO
  localparam logic [2:0] F3_AMO_W = 3'b010;

  // funct7 of OP
  localparam logic [6:0] F7_BASE = 7'b000_0000;
  localparam logic [6:0] F7_SUB_SRA = 7'b010_0000;  // sub, sra, andn, orn, xnor
  localparam logic [6:0] F7_MULDIV = 7'b000_0001;
  localparam logic [6:0] F7_SHADD = 7'b001_0000;  // sh1add, sh2add, sh3add
  localparam logic [6:0] F7_MINMAX_CLMUL = 7'b000_0101;  // min, max, minu, maxu
  localparam logic [6:0] F7_ROT = 7'b011_0000;  // rol, ror, rori, clz, ctz, cpop, sext
  localparam logic [6:0] F7_PACK = 7'b000_0100;  // pack, packh, zext.h, zip, unzip
  localparam logic [6:0] F7_BSET = 7'b001_0100;  // bset, bseti, orc.b
  localparam logic [6:0] F7_BCLR_BEXT = 7'b010_0100;  // bclr, bclri, bext, bexti
  localparam logic [6:0] F7_BINV_REV = 7'b011_0100;  // binv, binvi, rev8, brev8
  localparam logic [6:0] F7_CZERO = 7'b000_0111;  // czero.eqz, czero.nez

  // funct5 of AMO (instr[31:27])
  localparam logic [4:0] F5_LR = 5'b00010;
  localparam logic [4:0] F5_SC = 5'b00011;
  localparam logic [4:0] F5_AMOSWAP = 5'b00001;
  localparam logic [4:0] F5_AMOADD = 5'b00000;
  localparam logic [4:0] F5_AMOXOR = 5'b00100;
  localparam logic [4:0] F5_AMOAND = 5'b01100;
  localparam logic [4:0] F5_AMOOR = 5'b01000;
  localparam logic [4:0] F5_AMOMIN = 5'b10000;
  localparam logic [4:0] F5_AMOMAX = 5'b10100;
  localparam logic [4:0] F5_AMOMINU = 5'b11000;
  localparam logic [4:0] F5_AMOMAXU = 5'b11100;

  // Whole encodings of SYSTEM instructions without operands
  localparam logic [31:0] INSTR_ECALL = 32'h0000_0073;
  localparam logic [31:0] INSTR_EBREAK = 32'h0010_0073;
  localparam logic [31:0] INSTR_MRET = 32'h3020_0073;
  localparam logic [31:0] INSTR_WFI = 32'h1050_0073;
  localparam logic [31:0] INSTR_NOP = 32'h0000_0013;  // addi x0, x0, 0

  // ---------------------------------------------------------------------------------------------
  // Privilege levels
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    PRIV_U = 2'b00,
    PRIV_M = 2'b11
  } priv_e;

  // ---------------------------------------------------------------------------------------------
  // CSR addresses
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [11:0] {
    // Machine information
    CSR_MVENDORID  = 12'hF11,
    CSR_MARCHID    = 12'hF12,
    CSR_MIMPID     = 12'hF13,
    CSR_MHARTID    = 12'hF14,
    CSR_MCONFIGPTR = 12'hF15,
    // Machine trap setup
    CSR_MSTATUS    = 12'h300,
    CSR_MISA       = 12'h301,
    CSR_MIE        = 12'h304,
    CSR_MTVEC      = 12'h305,
    CSR_MCOUNTEREN = 12'h306,
    CSR_MSTATUSH   = 12'h310,
    // Machine trap handling
    CSR_MSCRATCH   = 12'h340,
    CSR_MEPC       = 12'h341,
    CSR_MCAUSE     = 12'h342,
    CSR_MTVAL      = 12'h343,
    CSR_MIP        = 12'h344,
    // Machine memory protection
    CSR_PMPCFG0    = 12'h3A0,
    CSR_PMPCFG1    = 12'h3A1,
    CSR_PMPCFG2    = 12'h3A2,
    CSR_PMPCFG3    = 12'h3A3,
    CSR_PMPADDR0   = 12'h3B0,
    CSR_PMPADDR15  = 12'h3BF,
    // Machine counters
    CSR_MCOUNTINHIBIT = 12'h320,
    CSR_MCYCLE     = 12'hB00,
    CSR_MINSTRET   = 12'hB02,
    CSR_MCYCLEH    = 12'hB80,
    CSR_MINSTRETH  = 12'hB82,
    // User counters (read-only shadows)
    CSR_CYCLE      = 12'hC00,
    CSR_INSTRET    = 12'hC02,
    CSR_CYCLEH     = 12'hC80,
    CSR_INSTRETH   = 12'hC82,
    // Debug triggers
    CSR_TSELECT    = 12'h7A0,
    CSR_TDATA1     = 12'h7A1,
    CSR_TDATA2     = 12'h7A2
  } csr_addr_e;

  // mstatus fields
  localparam int unsigned MSTATUS_MIE_BIT = 3;
  localparam int unsigned MSTATUS_MPIE_BIT = 7;
  localparam int unsigned MSTATUS_MPP_LSB = 11;
  localparam int unsigned MSTATUS_MPP_MSB = 12;
  localparam int unsigned MSTATUS_MPRV_BIT = 17;

  // mie / mip bits
  localparam int unsigned IRQ_M_SOFT_BIT = 3;
  localparam int unsigned IRQ_M_TIMER_BIT = 7;
  localparam int unsigned IRQ_M_EXT_BIT = 11;

  // mtvec modes
  localparam logic [1:0] MTVEC_DIRECT = 2'b00;
  localparam logic [1:0] MTVEC_VECTORED = 2'b01;

  // misa: MXL=1 (32-bit), extensions A, B (Zba, Zbb and Zbs together), C, I, M, U
  localparam logic [31:0] MISA_VALUE = (32'd1 << 30) | (32'd1 << 0) | (32'd1 << 1) |
      (32'd1 << 2) | (32'd1 << 8) | (32'd1 << 12) | (32'd1 << 20);

  // ---------------------------------------------------------------------------------------------
  // Exception causes (mcause with interrupt bit clear)
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [4:0] {
    EXC_INSTR_MISALIGNED = 5'd0,
    EXC_INSTR_ACCESS     = 5'd1,
    EXC_ILLEGAL_INSTR    = 5'd2,
    EXC_BREAKPOINT       = 5'd3,
    EXC_LOAD_MISALIGNED  = 5'd4,
    EXC_LOAD_ACCESS      = 5'd5,
    EXC_STORE_MISALIGNED = 5'd6,
    EXC_STORE_ACCESS     = 5'd7,
    EXC_ECALL_U          = 5'd8,
    EXC_ECALL_M          = 5'd11
  } exc_cause_e;

  // Interrupt causes (mcause with interrupt bit set)
  typedef enum logic [4:0] {
    IRQ_CAUSE_M_SOFT  = 5'd3,
    IRQ_CAUSE_M_TIMER = 5'd7,
    IRQ_CAUSE_M_EXT   = 5'd11
  } irq_cause_e;

endpackage
