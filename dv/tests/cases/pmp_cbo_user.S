// pmp_cbo_user.S: the PMP check of the cache-block operations (Zicbom) from U-mode. A cbo.*
// operates on the whole 32-byte block of its address, so the PMP must grant the access for
// every byte of the block: a region that matches only part of it denies, and a denied
// operation is a store/AMO access fault (mcause 7, mtval the address in rs1) that changes
// nothing in the cache. menvcfg.CBIE = 11 and CBCFE = 1, so every operation is legal in U-mode.
// PMP (TOR): region 0 [0, LINE_M) RWX; region 1 [LINE_M, LINE_M + 32) no access (M-mode only,
// not locked); region 2 [LINE_M + 32, LINE_P + 16) RWX; region 3 [LINE_P + 16, LINE_P + 32)
// no access (four regions: channel has four); LINE_U lies below LINE_M, in region 0. M-mode
// makes LINE_M and LINE_P dirty in the D-cache (stores), then U-mode runs:
//   1 cbo.inval, cbo.clean and cbo.flush of LINE_M: each denied (cause 7, mtval LINE_M);
//   2 cbo.inval of LINE_P, whose block is only half inside a U-mode region: denied;
//   3 cbo.flush of LINE_U, wholly inside a U-mode region: performed (no trap);
// and returns by ecall. M-mode then reads LINE_M and LINE_P: the dirty words are still there
// (a cbo.inval that skipped the PMP would have dropped them). A region that covers part of a
// block denies the operation in M-mode as well (doc/pmp.rst; the privileged architecture's
// rule that the matching region must hold every byte of the access), so M-mode turns every
// region off before its final flushes write the three lines back for the memory compare.
#include "ib_test.h"

#define PMP_TOR 0x08
#define PMP_RWX 0x07
#define MSTATUS_MPP (3 << 11)
#define MENVCFG_CBIE_INVAL (3 << 4)
#define MENVCFG_CBCFE (1 << 6)
#define LINE_M 0x80032000
#define LINE_P 0x80032040
#define LINE_U 0x80031fe0
#define VAL_M 0x4d4d4d4d
#define VAL_P 0x50505050

  .data
  .balign 4
pc_traps: .word 0
pc_tval: .space 16

  .text
  .globl main
main:
  SET_TRAP_HOOK(pc_hook)
  li t0, LINE_M >> 2
  csrw pmpaddr0, t0
  li t0, (LINE_M + 32) >> 2
  csrw pmpaddr1, t0
  li t0, (LINE_P + 16) >> 2
  csrw pmpaddr2, t0
  li t0, (LINE_P + 32) >> 2
  csrw pmpaddr3, t0
  li t0, (PMP_TOR | PMP_RWX) | (PMP_TOR << 8) | ((PMP_TOR | PMP_RWX) << 16) | (PMP_TOR << 24)
  csrw pmpcfg0, t0
  li t0, MENVCFG_CBIE_INVAL | MENVCFG_CBCFE
  csrw menvcfg, t0
  // Dirty lines in the D-cache
  li s1, LINE_M
  li t0, VAL_M
  sw t0, 0(s1)
  sw t0, 28(s1)
  li s2, LINE_P
  li t0, VAL_P
  sw t0, 0(s2)
  sw t0, 20(s2)
  li s3, LINE_U
  sw s3, 0(s3)
  fence
  jal ra, enter_user
  la t0, pc_traps
  lw t1, 0(t0)
  CHECK_EQ(t1, 4, 1)
  lw t1, 4(t0)
  CHECK_EQ(t1, LINE_M, 2)
  lw t1, 8(t0)
  CHECK_EQ(t1, LINE_M, 3)
  lw t1, 12(t0)
  CHECK_EQ(t1, LINE_M, 4)
  lw t1, 16(t0)
  CHECK_EQ(t1, LINE_P, 5)
  // The dirty data is kept
  lw t1, 0(s1)
  CHECK_EQ(t1, VAL_M, 6)
  lw t1, 28(s1)
  CHECK_EQ(t1, VAL_M, 7)
  lw t1, 0(s2)
  CHECK_EQ(t1, VAL_P, 8)
  lw t1, 20(s2)
  CHECK_EQ(t1, VAL_P, 9)
  lw t1, 0(s3)
  CHECK_REGS(t1, s3, 10)
  csrw pmpcfg0, zero
  cbo.flush (s1)
  cbo.flush (s2)
  cbo.flush (s3)
  fence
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
  cbo.inval (s1)                        // denied: M-mode-only line
  cbo.clean (s1)                        // denied
  cbo.flush (s1)                        // denied
  cbo.inval (s2)                        // denied: the block is half outside U-mode's region
  cbo.flush (s3)                        // performed
  ecall
  .option pop
  ret

// Trap hook (sw/ib_drv.h: a0 = mcause, a1 = mepc, a2 = mtval): an ecall from U-mode returns
// to M-mode after it; every other trap must be a store/AMO access fault (code 20 otherwise),
// whose mtval is logged (at most four); the program resumes after it.
pc_hook:
  li t0, IB_EXC_ECALL_U
  bne a0, t0, 1f
  li t0, MSTATUS_MPP
  csrs mstatus, t0
  addi a0, a1, 4
  ret
1:
  li t0, IB_EXC_STORE_ACCESS
  bne a0, t0, 2f
  la t0, pc_traps
  lw t1, 0(t0)
  li t2, 4
  bgeu t1, t2, 2f
  addi t1, t1, 1
  sw t1, 0(t0)
  slli t1, t1, 2
  add t1, t1, t0
  sw a2, 0(t1)
  addi a0, a1, 4
  ret
2:
  li a0, 20
  j ib_fail
