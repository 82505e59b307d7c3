// dcache_device: order and non-speculation of the Device region (doc/architecture.rst,
// "Memory map": in order, non-speculative, one access at a time; doc/dcache.rst, "Uncached
// and device paths"). Device loads and stores of every size to a few registers of the test
// bench's device space (it reads back what was written), interleaved with Uncached memory and
// Memory accesses: each load returns the last store to its bytes. Device loads placed on wrong
// paths, after branches that are mispredicted (an untrained branch taken, a branch whose
// history alternates, with the load in slot 1 of the branch's pair, a jal not yet in the BTB)
// into the forbidden window FORBID: the run sets +daxi_forbid_base and +daxi_forbid_bytes, and
// the AXI memory agent fails the test if any request reaches that window. The test ends with
// the whole-cache flush.
#include "dcache_test.h"

#define FORBID (IB_DEVICE_BASE + 0x10000)

  DC_LOG_SPACE

  .text
  .globl main
main:
  SET_TRAP_HOOK(dc_hook)
  li s1, IB_MEM_BASE + 0x3000
  li s2, IB_UNCACHED_BASE + 0x3000
  li s3, IB_DEVICE_BASE + 0x100
  li s4, FORBID

  // Device stores and loads in program order, mixed with the other regions
  li t2, 0x11223344
  sw t2, 0(s3)
  li t2, 0x55667788
  sw t2, 4(s3)
  li t2, 0x99
  sb t2, 1(s3)
  li t2, 0xAABB
  sh t2, 6(s3)
  sw t2, 0(s1)
  sw t2, 0(s2)
  lw a1, 0(s3)
  CHECK_EQ(a1, 0x11229944, 10)
  lw a1, 4(s3)
  CHECK_EQ(a1, 0xAABB7788, 11)
  lbu a1, 1(s3)
  CHECK_EQ(a1, 0x99, 12)
  lh a1, 6(s3)
  CHECK_EQ(a1, 0xFFFFAABB, 13)
  // Store, load, store, load of one register back to back
  li t2, 1
  sw t2, 8(s3)
  lw a1, 8(s3)
  addi t2, a1, 1
  sw t2, 8(s3)
  lw a2, 8(s3)
  CHECK_EQ(a1, 1, 14)
  CHECK_EQ(a2, 2, 15)
  // An Uncached store then a device load and a device store then an Uncached load
  li t2, 0x5A5A
  sw t2, 4(s2)
  lw a1, 0(s3)
  sw a1, 12(s3)
  lw a2, 4(s2)
  lw a3, 12(s3)
  CHECK_EQ(a2, 0x5A5A, 16)
  CHECK_EQ(a3, 0x11229944, 17)

  // ---------------------------------------------------------------- wrong paths
  // An untrained branch that is taken: the device load after it is fetched on the wrong path.
  li t3, 1
  .align 3
  bnez t3, 1f
  lw a4, 0(s4)
  lw a4, 4(s4)
1:
  // A branch whose direction alternates changes the global history, so that the always-taken
  // branch after it, whose operand comes from a load (resolved late), meets untrained
  // counters; the device load and store after it (slot 1 of its pair) are never executed.
  li s5, 16
2:
  lw t3, 0(s1)              // 0xAABB, never zero
  andi t4, s5, 1
  beqz t4, 3f
  nop
3:
  .align 3
  bnez t3, 4f
  lw a4, 8(s4)
  sw a4, 12(s4)
4:
  addi s5, s5, -1
  bnez s5, 2b
  // A jal not yet in the BTB: the device load and store after it are on the wrong path.
  .align 3
  j 6f
  lw a4, 20(s4)
  sw a4, 24(s4)
6:
  // A loop whose exit branch is mispredicted: the device access after the loop's back branch
  // is the fall-through only on the exit, which is correct; the one behind a taken-predicted
  // back branch at the exit is fetched after a misprediction and must wait until it is known.
  li s5, 8
7:
  addi s5, s5, -1
  bnez s5, 7b
  lw a5, 0(s3)
  CHECK_EQ(a5, 0x11229944, 20)

  LOG_COUNT_IS(0, 30)
  DC_FLUSH_ALL
  TEST_PASS

  DC_HOOK
