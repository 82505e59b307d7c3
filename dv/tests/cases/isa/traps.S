// traps.S: directed checks of synchronous exceptions and trap entry and return (RISC-V
// privileged specification, machine-level chapter; doc/architecture.rst, memory map):
// ecall from M and U, ebreak and c.ebreak, illegal 32-bit and 16-bit encodings with the
// instruction bits in mtval (reserved RVC encodings, custom opcode, reserved funct fields,
// unimplemented extensions, sret, nonexistent CSR, write to a read-only CSR), misaligned
// loads, stores and atomics with the address in mtval and no architectural effect, access
// faults outside the memory map for loads, stores, atomics and fetch, the mstatus stack on
// trap entry and mret, vectored mtvec (exceptions still go to the base), U-mode: privileged
// CSRs and mret illegal, counters gated by mcounteren. wfi is not run here: the core may wait
// in it until an interrupt is pending (privileged specification), and nothing would wake it;
// the nmi_wfi test covers it.
#include "isa_test.h"

#define UNMAPPED 0x30000000

  .data
  .align 2
trap_record:
trap_cause:
  .word 0
trap_epc:
  .word 0
trap_tval:
  .word 0
trap_status:
  .word 0
trap_resume:     // nonzero: the handler resumes there instead of after the instruction
  .word 0
trap_count:
  .word 0
trap_to_m:       // nonzero: the handler returns to M-mode
  .word 0
mis_data:
  .word 0x11223344
  .word 0x55667788
amo_data:
  .word 0

// The check: the last trap had this cause and this mepc.
#define EXPECT_TRAP(n, cause_, label) \
  lw a4, trap_cause;                  \
  CHECK(n, a4, cause_);               \
  lw a4, trap_epc;                    \
  la a5, label;                       \
  CHECK_REG(n, a4, a5)

#define EXPECT_TVAL(n, val) \
  lw a4, trap_tval;         \
  CHECK(n, a4, val)

#define EXPECT_TVAL_REG(n, reg) \
  lw a4, trap_tval;             \
  CHECK_REG(n, a4, reg)

// mtval of an illegal instruction: its bits, read from ITCM (lw: 4-byte aligned label).
#define EXPECT_TVAL_WORD(n, label) \
  la a5, label;                    \
  lw a5, 0(a5);                    \
  EXPECT_TVAL_REG(n, a5)

#define EXPECT_TVAL_HALF(n, label) \
  la a5, label;                    \
  lhu a5, 0(a5);                   \
  EXPECT_TVAL_REG(n, a5)

TEST_BEGIN
  csrr s0, mtvec
  la a0, handler
  csrw mtvec, a0
  csrw mie, x0

  // ECALL from M-mode; the mstatus stack: MPIE = old MIE, MIE = 0, MPP = M
  csrsi mstatus, 0x8
t_ecall:
  ecall
  EXPECT_TRAP(1, 11, t_ecall)
  EXPECT_TVAL(2, 0)
  lw a4, trap_status
  li a5, 0x1888
  and a4, a4, a5
  CHECK(3, a4, 0x1880)
  // mret: MIE = MPIE, MPIE = 1, MPP = U (the least-privileged mode)
  csrr a4, mstatus
  and a4, a4, a5
  CHECK(4, a4, 0x0088)
  csrci mstatus, 0x8

  // EBREAK and C.EBREAK
t_ebreak:
  ebreak
  EXPECT_TRAP(5, 3, t_ebreak)
t_cebreak:
  c.ebreak
  EXPECT_TRAP(6, 3, t_cebreak)

  // Illegal instructions: cause 2, mtval = the instruction bits
  .align 2
t_ill_custom:
  .word 0x0000000b         // custom-0 opcode
  EXPECT_TRAP(7, 2, t_ill_custom)
  EXPECT_TVAL(8, 0x0000000b)
t_ill_zero:
  .half 0x0000             // the all-zero halfword
  EXPECT_TRAP(9, 2, t_ill_zero)
  EXPECT_TVAL(10, 0)
t_ill_lwsp:
  .half 0x4002             // C.LWSP with rd = x0
  EXPECT_TRAP(11, 2, t_ill_lwsp)
  EXPECT_TVAL(12, 0x4002)
t_ill_addi4spn:
  .half 0x0004             // C.ADDI4SPN with nzuimm = 0
  EXPECT_TRAP(13, 2, t_ill_addi4spn)
  EXPECT_TVAL(14, 0x0004)
t_ill_lui:
  .half 0x6081             // C.LUI with nzimm = 0
  EXPECT_TRAP(15, 2, t_ill_lui)
  EXPECT_TVAL(16, 0x6081)
t_ill_jr:
  .half 0x8002             // C.JR with rs1 = x0
  EXPECT_TRAP(17, 2, t_ill_jr)
t_ill_srli:
  .half 0x9001             // C.SRLI with shamt[5] = 1 (RV32)
  EXPECT_TRAP(18, 2, t_ill_srli)
  EXPECT_TVAL(19, 0x9001)
t_ill_subw:
  .half 0x9c01             // C.SUBW (RV64 only)
  EXPECT_TRAP(20, 2, t_ill_subw)
t_ill_fldsp:
  .half 0x2002             // C.FLDSP (no D extension)
  EXPECT_TRAP(21, 2, t_ill_fldsp)
  .align 2
t_ill_slli:
  .word 0x02051513         // SLLI with shamt[5] = 1 (RV32)
  EXPECT_TRAP(22, 2, t_ill_slli)
  EXPECT_TVAL(23, 0x02051513)
  .align 2
t_ill_op:
  .word 0x40001033         // OP with funct7 = 0100000, funct3 = 001
  EXPECT_TRAP(24, 2, t_ill_op)
  .align 2
t_ill_clmul:
  .word 0x0a0515b3         // CLMUL (Zbc is not implemented)
  EXPECT_TRAP(25, 2, t_ill_clmul)
  EXPECT_TVAL(26, 0x0a0515b3)
  .align 2
t_ill_sret:
  .word 0x10200073         // SRET (no S-mode)
  EXPECT_TRAP(27, 2, t_ill_sret)
  .align 2
t_ill_csr0:
  csrr a0, 0x7c0           // no CSR at this address
  EXPECT_TRAP(28, 2, t_ill_csr0)
  EXPECT_TVAL_WORD(29, t_ill_csr0)
  .align 2
t_ill_csrw:
  csrw mhartid, a0         // write to a read-only CSR
  EXPECT_TRAP(30, 2, t_ill_csrw)
  EXPECT_TVAL_WORD(31, t_ill_csrw)
  li a1, 0
  .align 2
t_ill_csrs2:
  csrrs a0, mhartid, a1    // rs1 is not x0: a write is attempted, even of zero
  EXPECT_TRAP(32, 2, t_ill_csrs2)
  .align 2
t_ill_csrci:
  csrrci a0, mvendorid, 1
  EXPECT_TRAP(33, 2, t_ill_csrci)
  EXPECT_TVAL_WORD(34, t_ill_csrci)

  // Misaligned loads and stores: the address in mtval, nothing written
  la a0, mis_data
  li a1, 0x5a5a
t_mis_lw:
  lw a1, 1(a0)
  EXPECT_TRAP(35, 4, t_mis_lw)
  addi a2, a0, 1
  EXPECT_TVAL_REG(36, a2)
  CHECK(37, a1, 0x5a5a)
t_mis_lh:
  lh a1, 3(a0)
  EXPECT_TRAP(38, 4, t_mis_lh)
t_mis_lhu:
  lhu a1, 5(a0)
  EXPECT_TRAP(39, 4, t_mis_lhu)
  addi a2, a0, 5
  EXPECT_TVAL_REG(40, a2)
t_mis_sw:
  sw a1, 2(a0)
  EXPECT_TRAP(41, 6, t_mis_sw)
  addi a2, a0, 2
  EXPECT_TVAL_REG(42, a2)
t_mis_sh:
  sh a1, 1(a0)
  EXPECT_TRAP(43, 6, t_mis_sh)
  lw a3, 0(a0)
  CHECK(44, a3, 0x11223344)
  lw a3, 4(a0)
  CHECK(45, a3, 0x55667788)
  lh a3, 2(a0)
  CHECK(46, a3, 0x1122)

  // Misaligned atomics: LR is a load (4), SC and AMOs are stores (6)
  addi a2, a0, 2
t_mis_lr:
  lr.w a1, (a2)
  EXPECT_TRAP(47, 4, t_mis_lr)
t_mis_sc:
  sc.w a1, a3, (a2)
  EXPECT_TRAP(48, 6, t_mis_sc)
t_mis_amo:
  amoadd.w a1, a3, (a2)
  EXPECT_TRAP(49, 6, t_mis_amo)
  EXPECT_TVAL_REG(50, a2)
  CHECK(51, a1, 0x5a5a)

  // Access faults outside the memory map
  li a0, UNMAPPED
t_acc_lw:
  lw a1, 0(a0)
  EXPECT_TRAP(52, 5, t_acc_lw)
  EXPECT_TVAL(53, UNMAPPED)
t_acc_sw:
  sw a1, 8(a0)
  EXPECT_TRAP(54, 7, t_acc_sw)
  EXPECT_TVAL(55, UNMAPPED + 8)
  li a0, 0x50005000            // system-register block 5: no target, err
t_acc_lb:
  lb a1, 3(a0)
  EXPECT_TRAP(56, 5, t_acc_lb)
  EXPECT_TVAL(57, 0x50005003)
  li a0, 0x00001000            // below ITCM: outside the memory map
t_acc_sh:
  sh a1, 2(a0)
  EXPECT_TRAP(58, 7, t_acc_sh)
  li a0, 0x5ff00000            // above the core-local register window: outside the map
t_acc_lhu:
  lhu a1, 0(a0)
  EXPECT_TRAP(59, 5, t_acc_lhu)
  li a0, UNMAPPED
t_acc_amo:
  amoswap.w a1, a1, (a0)
  EXPECT_TRAP(60, 7, t_acc_amo)
  EXPECT_TVAL(61, UNMAPPED)
t_acc_sc:
  sc.w a1, a1, (a0)
  EXPECT_TRAP(62, 7, t_acc_sc)
  CHECK(63, a1, 0x5a5a)

  // Instruction access fault: mepc and mtval are the target, the jump itself retired
  la a1, t_fetch_back
  la a2, trap_resume
  sw a1, 0(a2)
  li a0, UNMAPPED
t_fetch:
  jalr a2, 0(a0)
t_fetch_link:
  j test_fail
t_fetch_back:
  lw a4, trap_cause
  CHECK(64, a4, 1)
  lw a4, trap_epc
  CHECK(65, a4, UNMAPPED)
  EXPECT_TVAL(66, UNMAPPED)
  la a5, t_fetch_link
  CHECK_REG(67, a2, a5)

  // Vectored mtvec: synchronous exceptions still go to the base address
  la a0, handler
  ori a0, a0, 1
  csrw mtvec, a0
t_vec_ecall:
  ecall
  EXPECT_TRAP(68, 11, t_vec_ecall)
  la a0, handler
  csrw mtvec, a0

  // U-mode
  csrw mcounteren, x0
  li a1, 0x1800
  csrc mstatus, a1
  la a1, u_code1
  csrw mepc, a1
  mret
u_code1:
t_u_ecall:
  ecall
t_u_csr:
  csrr a0, mscratch
  .align 2
t_u_cycle:
  csrr a0, cycle
t_u_mret:
  mret
  // Back to M-mode through an ecall the handler returns to m_back1
  la a1, m_back1
  la a2, trap_resume
  sw a1, 0(a2)
  li a1, 1
  la a2, trap_to_m
  sw a1, 0(a2)
t_u_ecall2:
  ecall
  j test_fail
m_back1:
  // The traps of u_code1 are compared one by one with Spike's trace; here the last one,
  // an ecall from U-mode (cause 8, mstatus.MPP = U), is checked.
  EXPECT_TRAP(71, 8, t_u_ecall2)
  lw a4, trap_status
  li a5, 0x1800
  and a4, a4, a5
  CHECK(72, a4, 0)

  // U-mode again, one trap at a time, each checked from M-mode
  la a0, u_code2
  jal ra, run_user
  EXPECT_TRAP(73, 2, t_u2_csr)
  EXPECT_TVAL_WORD(74, t_u2_csr)
  la a0, u_code3
  jal ra, run_user
  EXPECT_TRAP(75, 2, t_u3_cycle)
  la a0, u_code4
  jal ra, run_user
  EXPECT_TRAP(76, 2, t_u4_mret)
  // With mcounteren.CY and IR set, U-mode reads cycle and instret
  li a1, 5
  csrw mcounteren, a1
  la a0, u_code5
  jal ra, run_user
  EXPECT_TRAP(77, 8, t_u5_ecall)
  sub a3, a2, a1
  CHECK(78, a3, 1)
  csrw mcounteren, x0
  csrw mtvec, s0
TEST_END

// run_user: runs the U-mode code at a0 until its first trap, then returns in M-mode.
run_user:
  la a1, run_user_back
  la a2, trap_resume
  sw a1, 0(a2)
  li a1, 1
  la a2, trap_to_m
  sw a1, 0(a2)
  li a1, 0x1800
  csrc mstatus, a1
  csrw mepc, a0
  mret
run_user_back:
  ret

  .align 2
u_code2:
t_u2_csr:
  csrr a0, mscratch
  j test_fail
  .align 2
u_code3:
t_u3_cycle:
  csrr a0, cycle
  j test_fail
  .align 2
u_code4:
t_u4_mret:
  mret
  j test_fail
  .align 2
u_code5:
  csrr a0, cycle
  csrr a0, cycleh
  csrr a1, instret
  csrr a2, instret
  csrr a0, instreth
t_u5_ecall:
  ecall
  j test_fail

// Trap handler: records mcause, mepc, mtval and mstatus, counts the trap, and resumes after
// the trapping instruction (its length from its low bits) or at trap_resume; trap_to_m makes
// it return to M-mode. Uses t0, t1 and t2 only.
  .align 2
handler:
  la t1, trap_record
  csrr t0, mcause
  sw t0, 0(t1)
  csrr t0, mepc
  sw t0, 4(t1)
  csrr t0, mtval
  sw t0, 8(t1)
  csrr t0, mstatus
  sw t0, 12(t1)
  lw t2, 20(t1)
  addi t2, t2, 1
  sw t2, 20(t1)
  lw t2, 24(t1)
  beqz t2, 1f
  sw zero, 24(t1)
  li t2, 0x1800
  csrs mstatus, t2
1:
  lw t0, 16(t1)
  beqz t0, 2f
  sw zero, 16(t1)
  j 4f
2:
  csrr t0, mepc
  lhu t2, 0(t0)
  andi t2, t2, 3
  addi t0, t0, 2
  li t1, 3
  bne t2, t1, 4f
  addi t0, t0, 2
4:
  csrw mepc, t0
  mret
