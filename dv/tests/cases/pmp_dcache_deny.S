// pmp_dcache_deny.S: PMP denial of D-cache port accesses in the memory stage (doc/pmp.rst,
// "Memory-stage check"; doc/lsu.rst, "PMP denial"). Locked regions apply to M-mode:
// 0 NAPOT over the two words at DENY_HIT, 1 NA4 over DENY_MISS, 2 NA4 over DENY_UNC,
// 3 NA4 over DENY_DEV, none with a permission. Each access takes an access fault with
// mepc = the instruction and mtval = the address (cause 5 for loads and LR, 7 for stores,
// SC and AMOs): a cached load hit (its line filled by an allowed load), a cached load miss
// (its line never filled), an uncached load, a device load, an LR, an SC, an AMO, a store with
// a free store-buffer entry, a store behind four uncached stores that still drain and a device
// store. The allowed word beside the denied ones keeps its value and the uncached stores land
// (the reference model checks every retirement and every load's value).
// The hook checks cause (code 100), mepc (101) and mtval (102) and resumes at the
// expectation's address. The program ends with the whole D-cache flush (dcache_test.h).
#include "dcache_test.h"
#include "pmp_expect.h"

#define PMP_NA4 0x10
#define PMP_L 0x80
#define DENY_HIT (IB_MEM_BASE + 0x3000)
#define DENY_MISS (IB_MEM_BASE + 0x4000)
#define DENY_UNC (IB_UNCACHED_BASE + 0x3000)
#define DENY_DEV (IB_DEVICE_BASE + 0x100)
#define UNC_FILL (IB_UNCACHED_BASE + 0x3100)

PMP_EXPECT_RECORD

// A denied access at label lbl: expect cause with mtval = addr_reg, resume after it.
#define DENIED(cause, lbl, addr_reg, ...) \
  EXPECT(cause, lbl, addr_reg, 1f);        \
lbl:                                       \
  __VA_ARGS__;                             \
  j ib_fail;                               \
1:

  .text
  .globl main
main:
  SET_TRAP_HOOK(hook)
  .option push
  .option norvc
  li s1, DENY_HIT
  li s2, DENY_MISS
  li s3, DENY_UNC
  li s4, DENY_DEV
  li s5, UNC_FILL
  // Values beside the denied words, written before the regions are locked.
  li t2, 0x5a5a0001
  sw t2, 8(s1)
  // Regions 0-3 (the start-up code opened region 0 over everything; M-mode with no match is
  // allowed)
  csrw pmpcfg0, zero
  srli t0, s1, 2                        // NAPOT 8 bytes: address >> 2, bit 0 clear
  csrw pmpaddr0, t0
  srli t0, s2, 2
  csrw pmpaddr1, t0
  srli t0, s3, 2
  csrw pmpaddr2, t0
  srli t0, s4, 2
  csrw pmpaddr3, t0
  li t0, ((PMP_L | PMP_NA4) << 24) | ((PMP_L | PMP_NA4) << 16) | ((PMP_L | PMP_NA4) << 8) | \
         (PMP_L | PMP_NAPOT)
  csrw pmpcfg0, t0

  // Cached load hit: an allowed load of the same line fills it first.
  lw t2, 8(s1)
  li t3, 0x5a5a0001
  bne t2, t3, fail_1
  DENIED(IB_EXC_LOAD_ACCESS, d_hit, s1, lw a3, 0(s1))
  addi t4, s1, 4
  DENIED(IB_EXC_LOAD_ACCESS, d_hit_b, t4, lbu a3, 4(s1))
  // Cached load miss: nothing has touched the line of DENY_MISS
  DENIED(IB_EXC_LOAD_ACCESS, d_miss, s2, lw a3, 0(s2))
  // Uncached and device loads
  DENIED(IB_EXC_LOAD_ACCESS, d_unc, s3, lw a3, 0(s3))
  DENIED(IB_EXC_LOAD_ACCESS, d_dev, s4, lw a3, 0(s4))
  // LR, SC and AMO in Memory
  DENIED(IB_EXC_LOAD_ACCESS, d_lr, s1, lr.w a3, (s1))
  DENIED(IB_EXC_STORE_ACCESS, d_sc, s1, sc.w a3, t2, (s1))
  DENIED(IB_EXC_STORE_ACCESS, d_amo, s1, amoadd.w a3, t2, (s1))
  // Stores: one with a free entry, one behind four uncached stores that still drain
  DENIED(IB_EXC_STORE_ACCESS, d_st, s1, sw t2, 0(s1))
  sw t2, 0(s5)
  sw t2, 4(s5)
  sw t2, 8(s5)
  sw t2, 12(s5)
  DENIED(IB_EXC_STORE_ACCESS, d_st_full, s2, sw t2, 0(s2))
  DENIED(IB_EXC_STORE_ACCESS, d_st_dev, s4, sh t2, 0(s4))
  // Allowed words beside the denied ones are unchanged; the uncached stores landed.
  lw t2, 8(s1)
  li t3, 0x5a5a0001
  bne t2, t3, fail_2
  lw t2, 12(s5)
  li t3, 0x5a5a0001
  bne t2, t3, fail_4
  COUNT_IS(11, 5)
  .option pop
  DC_FLUSH_ALL
  TEST_PASS

fail_1:
  li a0, 1
  j ib_fail
fail_2:
  li a0, 2
  j ib_fail
fail_4:
  li a0, 4
  j ib_fail

hook:
  PMP_EXPECT_CHECK
