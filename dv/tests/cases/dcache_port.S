// dcache_port: data accesses to the regions behind the D-cache port. Loads of every size from
// Memory, Uncached and Device, LR, SC and AMOs there, each followed at once by a dependent
// instruction, and a load of Memory in the pair after an illegal instruction (its D-cache
// response is dropped by the flush, then the load runs again after the hook). While no memory
// answers behind the D-cache port, every one of them raises an access fault: a load or LR
// cause 5, an SC or AMO cause 7, mtval the address. The destination register keeps its value.
// fence and fence.i complete. The hook logs mcause and mtval of every trap and skips the
// instruction; the test compares the log with the expected list (code = check number).
#include "ib_test.h"

#define UNCACHED_BASE 0xC0000000

  .section .bss
  .align 3
dc_log:
  .skip 8 * 32              // mcause, mtval per trap
dc_count:
  .skip 4

// Checks trap n of the log: cause and address.
#define LOG_IS(n, cause, addr, code) \
  la t0, dc_log;                     \
  lw t1, (8 * (n))(t0);              \
  CHECK_EQ(t1, cause, code)          \
  lw t1, (8 * (n) + 4)(t0);          \
  CHECK_EQ(t1, addr, code + 1)

  .text
  .globl main
main:
  SET_TRAP_HOOK(dc_hook)
  li s1, IB_MEM_BASE
  li s2, UNCACHED_BASE
  li s3, IB_DEVICE_BASE

  // Loads of each region and size; the dependent add sees the unchanged destination.
  li a1, 0x1111
  lw a1, 0x40(s1)
  addi a2, a1, 1
  CHECK_EQ(a2, 0x1112, 1)
  lh a1, 0x22(s1)
  lbu a1, 0x7(s2)
  lhu a1, 0x12(s2)
  lw a1, 0x8(s3)
  lb a1, 0x3(s3)
  CHECK_EQ(a1, 0x1111, 2)

  // LR, SC and AMOs
  lr.w a3, (s1)
  li a3, 0x33
  sc.w a3, a3, (s1)
  CHECK_EQ(a3, 0x33, 3)
  amoadd.w a3, a3, (s1)
  amoswap.w a3, a3, (s2)
  lr.w a3, (s3)
  amoor.w a3, a3, (s3)
  CHECK_EQ(a3, 0x33, 4)

  // A load in the pair after an illegal instruction: flushed with its response outstanding
  .align 3
  .word 0xffffffff
  nop
  lw a4, 0x100(s1)

  fence
  fence.i
  fence rw, rw

  // The log
  la t0, dc_count
  lw t1, 0(t0)
  CHECK_EQ(t1, 14, 5)
  LOG_IS(0, IB_EXC_LOAD_ACCESS, IB_MEM_BASE + 0x40, 10)
  LOG_IS(1, IB_EXC_LOAD_ACCESS, IB_MEM_BASE + 0x22, 12)
  LOG_IS(2, IB_EXC_LOAD_ACCESS, UNCACHED_BASE + 0x7, 14)
  LOG_IS(3, IB_EXC_LOAD_ACCESS, UNCACHED_BASE + 0x12, 16)
  LOG_IS(4, IB_EXC_LOAD_ACCESS, IB_DEVICE_BASE + 0x8, 18)
  LOG_IS(5, IB_EXC_LOAD_ACCESS, IB_DEVICE_BASE + 0x3, 20)
  LOG_IS(6, IB_EXC_LOAD_ACCESS, IB_MEM_BASE, 22)
  LOG_IS(7, IB_EXC_STORE_ACCESS, IB_MEM_BASE, 24)
  LOG_IS(8, IB_EXC_STORE_ACCESS, IB_MEM_BASE, 26)
  LOG_IS(9, IB_EXC_STORE_ACCESS, UNCACHED_BASE, 28)
  LOG_IS(10, IB_EXC_LOAD_ACCESS, IB_DEVICE_BASE, 30)
  LOG_IS(11, IB_EXC_STORE_ACCESS, IB_DEVICE_BASE, 32)
  la t0, dc_log
  lw t1, (8 * 12)(t0)
  CHECK_EQ(t1, IB_EXC_ILLEGAL_INSTR, 34)
  LOG_IS(13, IB_EXC_LOAD_ACCESS, IB_MEM_BASE + 0x100, 36)
  TEST_PASS

// Trap hook: logs mcause and mtval, resumes after the instruction (2 or 4 bytes).
dc_hook:
  la t0, dc_count
  lw t1, 0(t0)
  addi t2, t1, 1
  sw t2, 0(t0)
  slli t1, t1, 3
  la t0, dc_log
  add t0, t0, t1
  sw a0, 0(t0)
  sw a2, 4(t0)
  lhu t2, 0(a1)
  andi t2, t2, 3
  li t3, 3
  addi a0, a1, 2
  bne t2, t3, 4f
  addi a0, a1, 4
4:
  ret
