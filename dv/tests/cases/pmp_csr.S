// pmp_csr.S: write and read-back behaviour of every pmpcfg and pmpaddr field (doc/pmp.rst,
// "Registers", "Lock"). Expected values are those of the page and the privileged
// specification: every pmpaddr bit of an implemented region is stored (G = 0), registers of
// regions at or above PmpRegions and pmpaddr16-63, pmpcfg4-15 read 0; each pmpcfg byte keeps
// R, W, X, A and L, reads bits [6:5] as 0 and W = 1 with R = 0 as W = 0; every A value (OFF,
// TOR, NA4, NAPOT) reads back. In U-mode a PMP CSR read or write is an illegal instruction.
// Locking: region 0 NA4 (R), region 2 TOR (R, W) above region 1's address and region 3 NAPOT
// of 16 bytes (no permission) are locked; their pmpaddr, region 1's pmpaddr (below a locked
// TOR region) and their pmpcfg bytes ignore writes while region 1's byte does not, L cannot
// be cleared, and the locked regions apply to M-mode loads, stores and AMOs. ftl also locks
// an empty TOR region 8, whose lower bound pmpaddr7 lies in another pmpcfg register.
#include "ib_test.h"

#define MSTATUS_MPP 0x1800

// Writes wval to csr, reads it back and checks the value read against expect (code).
#define WR_RD(csr, wval, expect, code) \
  li t0, wval;                         \
  csrw csr, t0;                        \
  csrr t1, csr;                        \
  CHECK_EQ(t1, expect, code)

// Same with register operands: the value written in t0, the expected one in t2.
#define WR_RD_REG(csr, code) \
  csrw csr, t0;              \
  csrr t1, csr;              \
  CHECK_REGS(t1, t2, code)

#define EXPECT(cause, tval_reg) \
  la t0, pc_rec;                \
  li t1, cause;                 \
  sw t1, 0(t0);                 \
  sw tval_reg, 4(t0)

  .data
  .balign 8
pc_rec:
  .word 0, 0, 0
  // Locked block: lk_base NA4 (R), lk_base+16..31 TOR (R, W), lk_base+32..47 NAPOT (none).
  .balign 64
lk_base:
  .word 0x11111111, 0, 0, 0
  .word 0x22222222, 0, 0, 0x33333333
  .word 0x44444444, 0, 0, 0
  .word 0x55555555, 0, 0, 0

  .text
  .globl main
main:
  SET_TRAP_HOOK(pc_hook)
  // Traps from U-mode are taken while mnstatus.NMIE is set (it resets to 0: Smrnmi)
  csrsi mnstatus, 8
  .option push
  .option norvc

  // pmpaddr of implemented regions: all 32 bits stored
  WR_RD(pmpaddr1, 0xffffffff, 0xffffffff, 1)
  WR_RD(pmpaddr1, 0x12345678, 0x12345678, 2)
  WR_RD(pmpaddr3, 0xa5a5a5a5, 0xa5a5a5a5, 3)
  WR_RD(pmpaddr2, 0x00000001, 0x00000001, 4)
#ifdef IB_CFG_CHANNEL
  // Regions 4-15 are not implemented
  WR_RD(pmpaddr4, 0xffffffff, 0, 5)
  WR_RD(pmpaddr15, 0xffffffff, 0, 6)
  WR_RD(pmpcfg1, 0x1f1f1f1f, 0, 7)
  WR_RD(pmpcfg3, 0x1f1f1f1f, 0, 8)
#else
  WR_RD(pmpaddr4, 0xffffffff, 0xffffffff, 5)
  WR_RD(pmpaddr15, 0x5a5a5a5a, 0x5a5a5a5a, 6)
  WR_RD(pmpcfg1, 0x7f7f7f7f, 0x1f1f1f1f, 7)
  WR_RD(pmpcfg3, 0x0a060302, 0x08040300, 8)
  WR_RD(pmpcfg2, 0x11101918, 0x11101918, 9)
  WR_RD(pmpcfg1, 0, 0, 10)
  WR_RD(pmpcfg2, 0, 0, 11)
  WR_RD(pmpcfg3, 0, 0, 12)
#endif
  WR_RD(0x3c0, 0xffffffff, 0, 13)   // pmpaddr16
  WR_RD(0x3ef, 0xffffffff, 0, 14)   // pmpaddr63
  WR_RD(0x3a4, 0x1f1f1f1f, 0, 15)   // pmpcfg4
  WR_RD(0x3af, 0x1f1f1f1f, 0, 16)   // pmpcfg15

  // pmpcfg0 bytes (regions 0-3; M-mode is not affected by unlocked regions)
  WR_RD(pmpcfg0, 0x7f7f7f7f, 0x1f1f1f1f, 20)   // bits [6:5] read 0
  WR_RD(pmpcfg0, 0x0a060302, 0x08040300, 21)   // W without R reads W = 0
  WR_RD(pmpcfg0, 0x11101918, 0x11101918, 22)   // every A value
  WR_RD(pmpcfg0, 0x05070401, 0x05070401, 23)   // X, RWX, RX, R
  WR_RD(pmpcfg0, 0x60606060, 0, 24)

  // U-mode: PMP CSRs are machine-mode CSRs. Region 3 NAPOT over everything (R, W, X).
  WR_RD(pmpaddr3, 0xffffffff, 0xffffffff, 25)
  WR_RD(pmpcfg0, 0x1f000000, 0x1f000000, 26)
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  la t0, u_part
  csrw mepc, t0
  mret
u_part:
  la t2, u_pmp_rd
  lw t2, 0(t2)
  EXPECT(IB_EXC_ILLEGAL_INSTR, t2)
u_pmp_rd:
  csrr t1, pmpcfg0
  la t2, u_pmp_wr
  lw t2, 0(t2)
  EXPECT(IB_EXC_ILLEGAL_INSTR, t2)
u_pmp_wr:
  csrw pmpaddr0, t1
  ecall                     // back to M-mode
  TRAP_COUNT_IS(pc_rec, 2, 27)

  // Locked regions
  la s0, lk_base
  srli t0, s0, 2
  csrw pmpaddr0, t0         // NA4 lk_base
  addi t0, t0, 4
  csrw pmpaddr1, t0         // TOR lower bound lk_base + 16
  addi t0, t0, 4
  csrw pmpaddr2, t0         // TOR upper bound lk_base + 32
  ori t0, t0, 1
  csrw pmpaddr3, t0         // NAPOT 16 bytes at lk_base + 32
  WR_RD(pmpcfg0, 0x988b0091, 0x988b0091, 30)
  srli t2, s0, 2
  li t0, 0
  WR_RD_REG(pmpaddr0, 31)   // locked NA4
  addi t2, t2, 4
  WR_RD_REG(pmpaddr1, 32)   // below the locked TOR region 2
  addi t2, t2, 4
  WR_RD_REG(pmpaddr2, 33)   // locked TOR
  ori t2, t2, 1
  WR_RD_REG(pmpaddr3, 34)   // locked NAPOT
  WR_RD(pmpcfg0, 0x00001100, 0x988b1191, 35)   // only region 1's byte changes
  WR_RD(pmpcfg0, 0, 0x988b0091, 36)            // L is not cleared

  // Locked regions apply to M-mode
  lw t1, 0(s0)
  CHECK_EQ(t1, 0x11111111, 40)
  EXPECT(IB_EXC_STORE_ACCESS, s0)
  sw zero, 0(s0)
  EXPECT(IB_EXC_STORE_ACCESS, s0)
  amoadd.w t1, t1, (s0)
  TRAP_COUNT_IS(pc_rec, 4, 41)
  lw t1, 0(s0)
  CHECK_EQ(t1, 0x11111111, 42)
  lw t1, 16(s0)             // TOR: R, W
  CHECK_EQ(t1, 0x22222222, 43)
  li t1, 0x66666666
  sw t1, 20(s0)
  addi s1, s0, 28
  amoadd.w t2, t1, (s1)
  lw t3, 28(s0)
  CHECK_EQ(t2, 0x33333333, 44)
  CHECK_EQ(t3, 0x99999999, 45)
  sw t1, 12(s0)             // between the regions: no match, M-mode allowed
  addi s1, s0, 32
  EXPECT(IB_EXC_LOAD_ACCESS, s1)
  lw t1, 32(s0)             // NAPOT, no permission
  addi s1, s0, 44
  EXPECT(IB_EXC_STORE_ACCESS, s1)
  sw t1, 44(s0)
  addi s1, s0, 46
  EXPECT(IB_EXC_LOAD_ACCESS, s1)
  lhu t1, 46(s0)
  TRAP_COUNT_IS(pc_rec, 7, 46)
  lw t1, 48(s0)             // above the NAPOT region
  CHECK_EQ(t1, 0x55555555, 47)

#ifndef IB_CFG_CHANNEL
  // A locked TOR region 8 (empty: pmpaddr7 = pmpaddr8) locks pmpaddr7, whose pmpcfg1 byte
  // stays writable
  WR_RD(pmpaddr7, 5, 5, 50)
  WR_RD(pmpaddr8, 5, 5, 51)
  WR_RD(pmpcfg2, 0x0000008f, 0x0000008f, 52)
  WR_RD(pmpaddr7, 9, 5, 53)
  WR_RD(pmpaddr8, 9, 5, 54)
  WR_RD(pmpcfg1, 0x19000000, 0x19000000, 55)
  WR_RD(pmpcfg1, 0, 0, 56)
  WR_RD(pmpcfg2, 0x1f1f1f00, 0x1f1f1f8f, 57)
  WR_RD(pmpaddr9, 7, 7, 58)
#endif
  .option pop
  TEST_PASS

// ecall from U returns to M-mode after the ecall; every other trap is checked (pc_rec: cause,
// mtval, count).
  .balign 4
pc_hook:
  li t0, IB_EXC_ECALL_U
  bne a0, t0, 1f
  li t1, MSTATUS_MPP
  csrs mstatus, t1
  addi a0, a1, 4
  ret
1:
  TRAP_HOOK(pc_rec, a2)
