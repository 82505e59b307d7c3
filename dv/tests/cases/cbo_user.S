// cbo_user.S: menvcfg.CBIE and CBCFE applied to the cache-block operations in U-mode (Zicbom,
// and menvcfg in the privileged specification; no S-mode, so no senvcfg). One pass for each
// CBCFE (0, 1) and each CBIE written (00, 01, 10, 11): M-mode writes menvcfg and checks the
// value read back (CBIE is WARL: the reserved 10 reads 00), then enters U-mode, which
//   * runs cbo.inval on line C, which is clean (legal unless CBIE = 00);
//   * with CBIE = 01 only: stores to line D and runs cbo.inval on it, which must be performed
//     as a flush (the store reaches memory: M-mode drops the line and reads it back);
//   * stores to line E and runs cbo.clean and cbo.flush on it (legal only with CBCFE = 1);
// and returns by ecall. Expected, from the specifications: cbo.clean and cbo.flush are illegal
// instructions with CBCFE = 0, cbo.inval with CBIE = 00 (or 10, read as 00); mtval is the
// encoding. The hook checks every trap (cause 2, mtval the instruction at mepc) and counts it;
// each pass checks its count. PMP region 0 (TOR over the whole address space, RWX) lets U-mode
// reach ITCM, DTCM and Memory. M-mode flushes every line it used before the end, so memory
// holds every store for the end-of-test comparison; the reference model checks every record.
#include "ib_test.h"

#define PMP_RWX_TOR 0x0F
#define MSTATUS_MPP (3 << 11)
#define MENVCFG_CBIE_SHIFT 4
#define MENVCFG_CBCFE (1 << 6)
#define LINE_C 0x80020000
#define LINE_D 0x80020040
#define LINE_E 0x80020080

  .data
  .balign 4
cu_traps:                   // traps counted in the current pass
  .word 0
cu_word:                    // the value stored to line D in the current pass
  .word 0

  .text
  .globl main
main:
  SET_TRAP_HOOK(cu_hook)
  li t0, 0xffffffff
  csrw pmpaddr0, t0
  li t0, PMP_RWX_TOR
  csrw pmpcfg0, t0
  // Line C: cached and clean before every pass
  li s1, LINE_C
  li t0, 0x0c0c0c0c
  sw t0, 0(s1)
  cbo.flush (s1)

// One pass: menvcfg written (cbie: the field as written, cbcfe: 0 or 1), the value it must
// read back, the traps U-mode must take; codes code .. code + 4.
#define PASS(cbie, cbcfe, readback, traps, code)                   \
  li t0, ((cbie) << MENVCFG_CBIE_SHIFT) | ((cbcfe) * MENVCFG_CBCFE); \
  csrw menvcfg, t0;                                                 \
  csrr a1, menvcfg;                                                 \
  CHECK_EQ(a1, readback, code)                                      \
  la t0, cu_traps;                                                  \
  sw zero, 0(t0);                                                   \
  li s3, (code) * 0x01010101;                                       \
  la t0, cu_word;                                                   \
  sw s3, 0(t0);                                                     \
  li s4, (cbie);                                                    \
  jal ra, enter_user;                                               \
  la t0, cu_traps;                                                  \
  lw a1, 0(t0);                                                     \
  CHECK_EQ(a1, traps, code + 1)                                     \
  li s1, LINE_D;                                                    \
  cbo.flush (s1);                                                   \
  li s1, LINE_E;                                                    \
  cbo.flush (s1);                                                   \
  li t0, (cbie);                                                    \
  li t1, 1;                                                         \
  bne t0, t1, 9f;                                                   \
  li s1, LINE_D;                                                    \
  lw a1, 0(s1);                                                     \
  CHECK_REGS(a1, s3, code + 2)                                      \
9:                                                                  \
  li s1, LINE_E;                                                    \
  lw a1, 0(s1);                                                     \
  CHECK_REGS(a1, s3, code + 3)

  PASS(0, 0, 0x00, 3, 10)
  PASS(1, 0, 0x10, 2, 20)
  PASS(2, 0, 0x00, 3, 30)
  PASS(3, 0, 0x30, 2, 40)
  PASS(0, 1, 0x40, 1, 50)
  PASS(1, 1, 0x50, 0, 60)
  PASS(2, 1, 0x40, 1, 70)
  PASS(3, 1, 0x70, 0, 80)

  // M-mode is not gated: every operation runs with menvcfg = 0
  csrw menvcfg, zero
  li s1, LINE_C
  cbo.clean (s1)
  cbo.flush (s1)
  cbo.inval (s1)
  la t0, cu_traps
  lw a1, 0(t0)
  CHECK_EQ(a1, 0, 90)
  lw a1, 0(s1)
  CHECK_EQ(a1, 0x0c0c0c0c, 91)
  TEST_PASS

// Enters U-mode at user_body with MPP = U; the body's ecall comes back in M-mode after it.
enter_user:
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  la t0, user_body
  csrw mepc, t0
  mret

  .option push
  .option norvc
  .balign 4
user_body:
  li s1, LINE_C
  cbo.inval (s1)
  li t0, 1
  bne s4, t0, 1f
  li s1, LINE_D
  sw s3, 0(s1)
  cbo.inval (s1)
  lw a1, 0(s1)
  CHECK_REGS(a1, s3, 5)
1:
  li s1, LINE_E
  sw s3, 0(s1)
  cbo.clean (s1)
  cbo.flush (s1)
  ecall
  .option pop
  ret

// Trap hook (sw/ib_drv.h: a0 = mcause, a1 = mepc, a2 = mtval): an ecall from U-mode returns to
// M-mode after it; every other trap must be an illegal instruction whose mtval is the
// instruction at mepc (code 6 otherwise); it is counted and the program resumes after it.
cu_hook:
  li t0, IB_EXC_ECALL_U
  bne a0, t0, 1f
  li t0, MSTATUS_MPP
  csrs mstatus, t0
  addi a0, a1, 4
  ret
1:
  li t0, IB_EXC_ILLEGAL_INSTR
  bne a0, t0, 2f
  lw t1, 0(a1)
  bne a2, t1, 2f
  la t0, cu_traps
  lw t1, 0(t0)
  addi t1, t1, 1
  sw t1, 0(t0)
  addi a0, a1, 4
  ret
2:
  li a0, 6
  j ib_fail
