// pmp_user_local.S: U-mode accesses to the core-local window (0x5000_0000) and to the
// peripheral port under the PMP (doc/irq.rst, "System-register bus"; doc/pmp.rst). Regions:
// 0 NAPOT over the first 4 KiB of the peripheral window (permissions set per phase), 1 NAPOT
// over the 64 KiB core-local window (R, W), 2 NAPOT over the whole address space (R, W, X).
// (1) U-mode, the window allowed by the PMP: a load or store of a register of every block
//     (controller THRESH, timer MTIME and MSIP, fault collector STATUS, cache control STATUS,
//     an unbuilt block) is answered err by the target: a precise load (5) or store (7) access
//     fault with mtval = the address, and the store changes nothing (THRESH, MSIP read back
//     in M-mode).
// (2) U-mode, the peripheral page R, W: a store and a load of a sequencer register pass.
// (3) R only: the store takes a store access fault and never reaches the port (the register
//     reads back its old value), the load passes.
// (4) No permission: the load and the store fault.
// (5) M-mode with mstatus.MPRV and MPP = U: a load of the window faults (the effective
//     privilege is U); with MPP = M it passes.
// U-mode asks for services with ecall (a7: 1 set pmpcfg0 to a0, 3 return in M-mode). The hook
// checks cause (code 100), mepc (101) and mtval (102) against the expectation.
#include "ib_test.h"
#include "pmp_expect.h"

#define PERIPH_NAPOT_4K ((0x40000000 | 0x7ff) >> 2)
#define SYSREG_NAPOT_64K ((0x50000000 | 0x7fff) >> 2)
#define CFG(r0, r1, r2) (((r2) << 16) | ((r1) << 8) | (r0))
#define CFG_BASE(r0) CFG(r0, PMP_NAPOT | PMP_R | PMP_W, PMP_NAPOT | PMP_R | PMP_W | PMP_X)
#define CFG_PERIPH_RW CFG_BASE(PMP_NAPOT | PMP_R | PMP_W)
#define CFG_PERIPH_R CFG_BASE(PMP_NAPOT | PMP_R)
#define CFG_PERIPH_NONE CFG_BASE(PMP_NAPOT)
#define SVC_PMPCFG 1
#define SVC_MACHINE 3
#define THRESH (IB_IRQC_BASE + 0x054)
#define FC_STATUS (IB_SYSREG_BASE + 0x2000)
#define CC_STATUS (IB_SYSREG_BASE + 0x3008)
#define BLOCK4 (IB_SYSREG_BASE + 0x4000)

PMP_EXPECT_RECORD

#define LOAD(rd, mem) lw rd, mem
#define LOADH(rd, mem) lh rd, mem
#define STORE(rs, mem) sw rs, mem
// A U-mode load (LOAD, LOADH) or store (STORE) of address addr that must fault with cause.
#define FAULTS(op, cause, addr, n)        \
  li s2, addr;                            \
  EXPECT(cause, u_f##n, s2, u_f##n##_done); \
u_f##n:                                   \
  op(t1, 0(s2));                           \
u_f##n##_done:

#define SVC(n) \
  li a7, n;    \
  ecall

  .text
  .globl main
main:
  SET_TRAP_HOOK(hook)
  .option push
  .option norvc
  li t0, PERIPH_NAPOT_4K
  csrw pmpaddr0, t0
  li t0, SYSREG_NAPOT_64K
  csrw pmpaddr1, t0
  li t0, -1
  csrw pmpaddr2, t0
  li t0, CFG_PERIPH_RW
  csrw pmpcfg0, t0
  // M-mode: THRESH = 1, a sequencer register = 0x1111_1111
  li s0, THRESH
  li t0, 1
  sw t0, 0(s0)
  li s1, IB_SEQ_REG(2)
  li t0, 0x11111111
  sw t0, 0(s1)
  lw t1, 0(s1)
  CHECK_REGS(t1, t0, 1)

  ENTER_USER(user_main)

user_main:
  // (1) Every block of the core-local window answers a U-mode access with err
  FAULTS(LOAD, IB_EXC_LOAD_ACCESS, THRESH, 1)
  FAULTS(STORE, IB_EXC_STORE_ACCESS, THRESH, 2)
  FAULTS(LOAD, IB_EXC_LOAD_ACCESS, IB_MTIME, 3)
  li s3, 1
  li s2, IB_MSIP
  EXPECT(IB_EXC_STORE_ACCESS, u_msip, s2, u_msip_done)
u_msip:
  sw s3, 0(s2)                          // would raise the software interrupt
u_msip_done:
  FAULTS(LOAD, IB_EXC_LOAD_ACCESS, FC_STATUS, 4)
  FAULTS(LOAD, IB_EXC_LOAD_ACCESS, CC_STATUS, 5)
  FAULTS(LOAD, IB_EXC_LOAD_ACCESS, BLOCK4, 6)
  FAULTS(LOADH, IB_EXC_LOAD_ACCESS, IB_IRQC_BASE + 0x010, 7)
  COUNT_IS(8, 2)

  // (2) The peripheral page with R and W
  li t0, 0x22222222
  sw t0, 0(s1)
  lw t1, 0(s1)
  CHECK_REGS(t1, t0, 3)
  COUNT_IS(8, 4)

  // (3) R only: the store faults and does not reach the port
  li a0, CFG_PERIPH_R
  SVC(SVC_PMPCFG)
  li t0, 0x33333333
  EXPECT(IB_EXC_STORE_ACCESS, u_st_r, s1, u_st_r_done)
u_st_r:
  sw t0, 0(s1)
u_st_r_done:
  lw t1, 0(s1)
  CHECK_EQ(t1, 0x22222222, 5)
  COUNT_IS(9, 6)

  // (4) No permission: load and store fault
  li a0, CFG_PERIPH_NONE
  SVC(SVC_PMPCFG)
  EXPECT(IB_EXC_LOAD_ACCESS, u_ld_n, s1, u_ld_n_done)
u_ld_n:
  lw t1, 0(s1)
u_ld_n_done:
  li t0, 0x44444444
  EXPECT(IB_EXC_STORE_ACCESS, u_st_n, s1, u_st_n_done)
u_st_n:
  sw t0, 0(s1)
u_st_n_done:
  COUNT_IS(11, 7)
  SVC(SVC_MACHINE)

  // Back in M-mode: nothing of the denied or refused stores arrived
  li t0, CFG_PERIPH_RW
  csrw pmpcfg0, t0
  lw t1, 0(s1)
  CHECK_EQ(t1, 0x22222222, 8)
  lw t1, 0(s0)
  CHECK_EQ(t1, 1, 9)                    // THRESH unchanged
  li t2, IB_MSIP
  lw t1, 0(t2)
  CHECK_EQ(t1, 0, 10)                   // MSIP unchanged
  csrr t1, mip
  andi t1, t1, 8
  CHECK_EQ(t1, 0, 11)

  // (5) MPRV with MPP = U: the window faults; with MPP = M it answers
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  li t0, MSTATUS_MPRV
  csrs mstatus, t0
  EXPECT(IB_EXC_LOAD_ACCESS, m_mprv, s0, m_mprv_done)
m_mprv:
  lw t1, 0(s0)
m_mprv_done:
  // the trap's mret returned to M with MPP = U again: MPRV still applies
  li t0, MSTATUS_MPP
  csrs mstatus, t0
  lw t1, 0(s0)
  CHECK_EQ(t1, 1, 12)
  li t0, MSTATUS_MPRV
  csrc mstatus, t0
  COUNT_IS(12, 13)
  li t0, 0
  sw t0, 0(s0)
  .option pop
  TEST_PASS

// Services for U-mode (ecall from U), else the checked trap of pmp_expect.
hook:
  li t0, IB_EXC_ECALL_U
  bne a0, t0, 5f
  li t0, SVC_PMPCFG
  bne a7, t0, 7f
  lw t1, 16(sp)                         // the caller's a0
  csrw pmpcfg0, t1
  j 9f
7:
  li t1, MSTATUS_MPP
  csrs mstatus, t1
9:
  addi a0, a1, 4
  ret
5:
  PMP_EXPECT_CHECK
